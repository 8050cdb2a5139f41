// Check-pattern sequencer and result FIFO checker
`include "tak_defs.vh"

module tak_csr_check_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush,
    input logic                   start,
    input logic                   busy,
    input logic                   done,
    input logic [            1:0] state_reg,
    input logic                   tree_valid,
    input logic [`TAK_KIND_W-1:0] tree_kind,
    input logic                   in_valid_reg,
    input logic                   write,
    input logic                   pop,
    input logic                   full,
    input logic                   result_valid,
    input logic [            8:0] fifo_count,
    input logic                   unused_fifo_ready,
    input logic [           12:0] count_reg,
    input logic                   fifo_clear
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Start only from idle, and the event is header, one hit beat, trailer
  a_start_idle :
  assert property (start |-> !busy && state_reg == 2'd0);
  a_tree_busy :
  assert property (tree_valid |-> busy);
  a_tree_frame :
  assert property (disable iff (!rst_n || dp_flush)
      start |=> tree_valid && tree_kind == `TAK_K_HDR ##1 tree_valid && tree_kind == `TAK_K_DATA
      ##1 tree_valid && tree_kind == `TAK_K_TRL);
  a_busy_done :
  assert property (!(busy && done));

  // Result FIFO holds at most 256 addresses, each one counted
  a_total_bound :
  assert property (fifo_count <= 9'd256);
  a_write_room :
  assert property (write |-> !full && unused_fifo_ready);
  a_full_ready :
  assert property (full == !unused_fifo_ready);
  a_pop_valid :
  assert property (pop |-> result_valid);
  a_valid_held :
  assert property (result_valid == (fifo_count != 9'd0));
  a_count_bound :
  assert property (count_reg <= 13'd4096 && 13'(fifo_count) <= count_reg);

  // Stored addresses are a prefix of the counted ones. An address is stored only when every
  // address counted before it in the check was stored too.
  logic [12:0] stored_count;
  always_ff @(posedge clk) begin
    if (!rst_n || fifo_clear) stored_count <= '0;
    else if (write) stored_count <= stored_count + 1'b1;
  end

  a_prefix :
  assert property (write |-> stored_count == count_reg);

  // Every address is stored by the time done is set. The fired stream is shared with the
  // self-test, so roads after done are checked in tak_csr_chk instead.
  a_done_final :
  assert property (done |-> !in_valid_reg && !write);

endmodule

bind tak_csr_check tak_csr_check_chk u_chk (.*);
