// Top-level checker: the bank and penc around the bank self-test

module tak_top_chk (
    input logic clk,
    input logic rst_n,
    input logic selftest_busy,
    input logic bank_held,
    input logic bank_idle,
    input logic penc_idle,
    input logic sm_valid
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

endmodule

bind tak_top tak_top_chk u_top_chk (.*);
