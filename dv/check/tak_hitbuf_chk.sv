// Assertions of tak_hitbuf
`include "tak_defs.vh"

module tak_hitbuf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         dp_flush_reg,
    input logic         sm_valid,
    input logic [  1:0] sm_kind,
    input logic [  7:0] sm_lane_valid,
    input logic [255:0] sm_data,
    input logic [  1:0] page_busy_reg,
    input logic [  1:0] page_release,
    input logic [  7:0] s0_valid_reg,
    input logic         s0_page_reg,
    input logic [  7:0] hb_head_rd_en,
    input logic [  7:0] hb_head_rd_page
);

  // A header claims a free page, and only a busy page is released
  property p_header_free_page;
    @(posedge clk) disable iff (!rst_n || dp_flush_reg)
        (sm_valid && sm_kind == `TAK_K_HDR) |-> !page_busy_reg[sm_data[`TAK_D_CTX]];
  endproperty
  a_header_free_page :
  assert property (p_header_free_page);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush_reg)
      (page_release != 2'b00) |-> ((page_release & ~page_busy_reg) == 2'b00));

  // Comb never reads a page while hits of that page are still being inserted
  genvar l;
  generate
    for (l = 0; l < 8; l++) begin : g_layer
      a_head_read_after_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (hb_head_rd_en[l] && s0_valid_reg[l]) |-> (hb_head_rd_page[l] != s0_page_reg));
    end
  endgenerate

  // At most 256 stored hits per layer and event
  int count[8];
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      for (int i = 0; i < 8; i++) count[i] <= 0;
    end else if (sm_valid && sm_kind == `TAK_K_HDR) begin
      for (int i = 0; i < 8; i++) count[i] <= 0;
    end else if (sm_valid && sm_kind == `TAK_K_DATA) begin
      for (int i = 0; i < 8; i++) begin
        if (sm_lane_valid[i]) begin
          a_hit_cap :
          assert (count[i] < `TAK_HITS_PER_LAYER)
          else
            $error("layer %0d: more than %0d stored hits (%0d)", i, `TAK_HITS_PER_LAYER, count[i]);
          count[i] <= count[i] + 1;
        end
      end
    end
  end

endmodule

bind tak_hitbuf tak_hitbuf_chk u_chk (.*);
