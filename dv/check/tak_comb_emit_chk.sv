// Assertions of tak_comb_emit
module tak_comb_emit_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic [3:0] ch_done_reg,
    input logic       ch_road_done,
    input logic       send_start,
    input logic       started_reg,
    input logic       ccq_valid,
    input logic       frame_valid,
    input logic       send_frame,
    input logic       chq_pop,
    input logic       chq_valid,
    input logic       ccq_pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // The count of roads with hits sent and combinations pending never wraps
  a_done_underflow :
  assert property (send_start |-> ch_done_reg != 4'd0);
  a_done_overflow :
  assert property (ch_road_done && !send_start |-> ch_done_reg != 4'd15);

  // A started road stays at the head of the CC queue
  a_started :
  assert property (started_reg |-> ccq_valid);

  // Headers and trailers find their data
  a_frame :
  assert property (send_frame |-> frame_valid);
  a_pops :
  assert property (chq_pop |-> chq_valid);

endmodule

bind tak_comb_emit tak_comb_emit_chk u_chk (.*);
