// Top-level checker: the bank and penc around the bank self-test, and the chain ports

module tak_top_chk (
    input logic clk,
    input logic rst_n,
    input logic selftest_busy,
    input logic bank_held,
    input logic bank_idle,
    input logic penc_idle,
    input logic sm_valid,
    input logic flush_busy,
    input logic s_chain_tready,
    input logic m_mon_tvalid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A run ends, normally or by an abort, with the bank and penc idle
  a_selftest_free :
  assert property (!selftest_busy && $past(selftest_busy) |-> bank_idle && penc_idle);

  // No SM item reaches the bank mux while check-pattern or the self-test holds it
  a_bank_quiet :
  assert property (bank_held |-> !sm_valid);

  // s_chain takes nothing while a flush is busy, and both chain ports are quiet in the reset
  a_chain_flush :
  assert property (flush_busy |-> !s_chain_tready);
  a_chain_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_chain_tready && !m_mon_tvalid);

endmodule

bind tak_top tak_top_chk u_top_chk (.*);
