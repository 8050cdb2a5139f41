// Assertions of tak_hitbuf_layer
module tak_hitbuf_layer_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic wr_page,
    input logic s1_valid_reg,
    input logic s1_page_reg,
    input logic head_rd_en,
    input logic head_rd_page,
    input logic hit_rd_en_a,
    input logic hit_rd_page_a,
    input logic hit_rd_en_b,
    input logic hit_rd_page_b
);

  // The head RAM read port of a page has one user at a time
  a_head_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && head_rd_en) |-> (wr_page != head_rd_page));

  // Hit reads never meet an insertion into the same page
  a_hit_a_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_rd_en_a && s1_valid_reg) |-> (hit_rd_page_a != s1_page_reg));
  a_hit_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hit_rd_en_b && s1_valid_reg) |-> (hit_rd_page_b != s1_page_reg));

endmodule

bind tak_hitbuf_layer tak_hitbuf_layer_chk u_chk (.*);
