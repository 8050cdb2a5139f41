// Layer FIFO checker
module tak_ingress_fifo_chk #(
    parameter FIFO_DEPTH = 512,
    parameter COUNT_W    = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               push,
    input logic               pop,
    input logic               head_valid,
    input logic [COUNT_W-1:0] ram_count_reg,
    input logic               rd_issue,
    input logic               unused_prefetch_ready,
    input logic [        1:0] prefetch_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear); a_no_overflow :
  assert property (push |-> ram_count_reg < FIFO_DEPTH || rd_issue);
  a_count_bound :
  assert property (ram_count_reg <= FIFO_DEPTH);
  a_no_underflow :
  assert property (pop |-> head_valid);
  a_prefetch_room :
  assert property (unused_prefetch_ready || !$past(rd_issue));
  a_prefetch_bound :
  assert property (prefetch_count <= 2'd3);

  // An empty head is refilled within the RAM read latency
  a_refill :
  assert property (!head_valid && ram_count_reg != '0 |-> ##2 head_valid);

endmodule

bind tak_ingress_fifo tak_ingress_fifo_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .COUNT_W   (COUNT_W)
) u_chk (.*);
