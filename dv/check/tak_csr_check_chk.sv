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
    input logic                   road_valid,
    input logic                   road_done,
    input logic                   write,
    input logic                   pop,
    input logic                   full,
    input logic                   result_valid,
    input logic [            8:0] total_reg,
    input logic [            8:0] ram_count_reg,
    input logic                   inflight_reg,
    input logic [            1:0] prefetch_count,
    input logic [           12:0] count_reg,
    input logic                   rd_issue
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
  a_roads_busy :
  assert property (disable iff (!rst_n || dp_flush) (road_valid || road_done) |-> busy);

  // Result FIFO pointers never pass each other
  a_total_bound :
  assert property (total_reg <= 9'd256);
  a_write_room :
  assert property (write |-> !full);
  a_pop_valid :
  assert property (pop |-> result_valid);
  a_held_words :
  assert property (total_reg == ram_count_reg + 9'(inflight_reg) + 9'(prefetch_count));
  a_prefetch_room :
  assert property (rd_issue |-> prefetch_count + 2'(inflight_reg) < 2'd2);
  a_count_bound :
  assert property (count_reg <= 13'd4096 && 13'(total_reg) <= count_reg);

endmodule

bind tak_csr_check tak_csr_check_chk u_chk (.*);
