// Top-level checker: the bank and penc around the bank self-test, the chain ports and the ports in
// the reset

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
    input logic m_mon_tvalid,
    input logic [7:0] s_hit_tready,
    input logic s_load_tready,
    input logic m_track_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid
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

  // Every other handshake output is quiet in every cycle with rst_n low, the first one included,
  // before an edge has sampled the reset
  a_ports_reset :
  assert property (disable iff (1'b0) !rst_n |-> s_hit_tready == '0 && !s_load_tready &&
      !m_track_tvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid);

endmodule

bind tak_top tak_top_chk u_top_chk (.*);
