// tak_comb_fetch behind a hit store whose chain a never ends before chain b
`include "tak_defs.vh"

module tak_comb_fetch_chains (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear_next,
    input  wire                         req_valid,
    output wire                         req_ready,
    input  wire                         req_fire,
    input  wire                         req_page,
    input  wire [    `TAK_BUCKET_W-1:0] req_bucket,
    input  wire [        `TAK_SS_W-1:0] req_ss,
    input  wire [        `TAK_DC_W-1:0] req_mask,
    output wire                         head_rd_en,
    output wire                         head_rd_page,
    output wire [    `TAK_BUCKET_W-1:0] head_rd_bucket,
    input  wire [   `TAK_HB_HEAD_W-1:0] head_rd_data,
    output wire                         hit_rd_en_a,
    output wire                         hit_rd_page_a,
    output wire [      `TAK_HIDX_W-1:0] hit_rd_addr_a,
    input  wire [    `TAK_HB_HIT_W-1:0] hit_rd_data_a,
    output wire                         hit_rd_en_b,
    output wire                         hit_rd_page_b,
    output wire [      `TAK_HIDX_W-1:0] hit_rd_addr_b,
    input  wire [    `TAK_HB_HIT_W-1:0] hit_rd_data_b,
    output wire                         res_valid,
    input  wire                         res_ready,
    output wire [                  3:0] res_count,
    output wire                         res_over,
    output wire [`TAK_FETCH_HITS_W-1:0] res_hits,
    output wire                         idle,
    output wire                         pend_a_known
);

  localparam NEXT_V = 40;
  localparam STOP_COUNT = 4'd9;

  // The hitbuf inserts each hit at the head of its bucket, so the second head pointer is valid only
  // with the first, and chain b, one hit behind chain a, never has a next hit where chain a has none
  reg [`TAK_HB_HEAD_W-1:0] head_data;
  reg [ `TAK_HB_HIT_W-1:0] hit_data_a;

  always @(*) begin
    head_data = head_rd_data;
    head_data[`TAK_HB_V0] = head_rd_data[`TAK_HB_V0] || head_rd_data[`TAK_HB_V1];
    hit_data_a = hit_rd_data_a;
    hit_data_a[NEXT_V] = hit_rd_data_a[NEXT_V] || (u_fetch.walk_pend_b_reg && hit_rd_data_b[NEXT_V]);
  end

  tak_comb_fetch u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_next    (clear_next),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_fire      (req_fire),
      .req_page      (req_page),
      .req_bucket    (req_bucket),
      .req_ss        (req_ss),
      .req_mask      (req_mask),
      .head_rd_en    (head_rd_en),
      .head_rd_page  (head_rd_page),
      .head_rd_bucket(head_rd_bucket),
      .head_rd_data  (head_data),
      .hit_rd_en_a   (hit_rd_en_a),
      .hit_rd_page_a (hit_rd_page_a),
      .hit_rd_addr_a (hit_rd_addr_a),
      .hit_rd_data_a (hit_data_a),
      .hit_rd_en_b   (hit_rd_en_b),
      .hit_rd_page_b (hit_rd_page_b),
      .hit_rd_addr_b (hit_rd_addr_b),
      .hit_rd_data_b (hit_rd_data_b),
      .res_valid     (res_valid),
      .res_ready     (res_ready),
      .res_count     (res_count),
      .res_over      (res_over),
      .res_hits      (res_hits),
      .idle          (idle)
  );

  // Lemma for the induction. After an early stop the mutant can keep walk_pend_a_reg set while
  // the count sits at its stop value, where no kept hit can change.
  assign pend_a_known = (u_fetch.walk_active_reg || (u_fetch.walk_count_reg != STOP_COUNT)) &&
      u_fetch.walk_pend_a_reg;

endmodule
