// Front-end partition for layout: ingress, superstrip map and hit buffer, wired as in tak_top
`include "tak_defs.vh"

module tak_part_front (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Control
    input  wire                                   dp_flush,
    input  wire                                   flush_busy,
    input  wire                                   run,
    input  wire [                           15:0] timeout,
    input  wire                                   pend_valid,
    input  wire                                   pend_by_tag,
    input  wire [                 `TAK_TAG_W-1:0] pend_tag,
    input  wire [                           31:0] pend_mode0,
    input  wire [                           31:0] pend_mode1,
    input  wire [                 `TAK_GEN_W-1:0] pend_gen,
    output wire                                   pend_taken,
    output wire [                 `TAK_TAG_W-1:0] taken_tag,
    output wire [                           31:0] act_mode0,
    output wire [                           31:0] act_mode1,
    output wire [                 `TAK_GEN_W-1:0] act_gen,
    output wire [                 `TAK_TAG_W-1:0] expected_tag,
    input  wire [                            1:0] ctx_release,
    input  wire [                            1:0] page_release,
    output wire [                            3:0] idle_drops,
    input  wire                                   check_busy,
    output wire                                   next_ctx,
    output wire                                   idle,
    // Hit streams
    input  wire [             `TAK_LAYERS*32-1:0] s_hit_tdata,
    input  wire [     `TAK_LAYERS*`TAK_TAG_W-1:0] s_hit_tuser,
    input  wire [                `TAK_LAYERS-1:0] s_hit_tlast,
    input  wire [                `TAK_LAYERS-1:0] s_hit_tvalid,
    output wire [                `TAK_LAYERS-1:0] s_hit_tready,
    // Spy taps
    output wire [                `TAK_LAYERS-1:0] tap_valid,
    output wire [             `TAK_LAYERS*32-1:0] tap_data,
    output wire [     `TAK_LAYERS*`TAK_TAG_W-1:0] tap_tag,
    output wire [                `TAK_LAYERS-1:0] tap_last,
    // Map table writes
    input  wire                                   mt_wr_en,
    input  wire [                           10:0] mt_wr_addr,
    input  wire [                  `TAK_MT_W-1:0] mt_wr_data,
    // Hit bus to the bank
    output wire                                   sm_valid,
    output wire [                `TAK_KIND_W-1:0] sm_kind,
    output wire [                `TAK_LAYERS-1:0] sm_lane_valid,
    output wire [      `TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    // Hit buffer read ports
    input  wire [                `TAK_LAYERS-1:0] hb_head_rd_en,
    input  wire [                `TAK_LAYERS-1:0] hb_head_rd_page,
    input  wire [  `TAK_LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket,
    output wire [ `TAK_LAYERS*`TAK_HB_HEAD_W-1:0] hb_head_rd_data,
    input  wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_en,
    input  wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_page,
    input  wire [  `TAK_LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr,
    output wire [`TAK_LAYERS*2*`TAK_HB_HIT_W-1:0] hb_hit_rd_data
);

  wire                            ig_valid;
  wire [         `TAK_KIND_W-1:0] ig_kind;
  wire [         `TAK_LAYERS-1:0] ig_lane_valid;
  wire [`TAK_LAYERS*`TAK_IL_W-1:0] ig_data;
  wire                            ingress_idle;
  wire                            ssmap_idle;
  wire                            hitbuf_idle;

  tak_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .flush_busy   (flush_busy),
      .run          (run),
      .timeout      (timeout),
      .s_hit_tdata  (s_hit_tdata),
      .s_hit_tuser  (s_hit_tuser),
      .s_hit_tlast  (s_hit_tlast),
      .s_hit_tvalid (s_hit_tvalid),
      .s_hit_tready (s_hit_tready),
      .pend_valid   (pend_valid),
      .pend_by_tag  (pend_by_tag),
      .pend_tag     (pend_tag),
      .pend_mode0   (pend_mode0),
      .pend_mode1   (pend_mode1),
      .pend_gen     (pend_gen),
      .pend_taken   (pend_taken),
      .taken_tag    (taken_tag),
      .act_mode0    (act_mode0),
      .act_mode1    (act_mode1),
      .act_gen      (act_gen),
      .expected_tag (expected_tag),
      .ctx_release  (ctx_release),
      .page_release (page_release),
      .idle_drops   (idle_drops),
      .check_busy   (check_busy),
      .next_ctx     (next_ctx),
      .tap_valid    (tap_valid),
      .tap_data     (tap_data),
      .tap_tag      (tap_tag),
      .tap_last     (tap_last),
      .ig_valid     (ig_valid),
      .ig_kind      (ig_kind),
      .ig_lane_valid(ig_lane_valid),
      .ig_data      (ig_data),
      .idle         (ingress_idle)
  );

  tak_ssmap u_ssmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .ig_valid     (ig_valid),
      .ig_kind      (ig_kind),
      .ig_lane_valid(ig_lane_valid),
      .ig_data      (ig_data),
      .mt_wr_en     (mt_wr_en),
      .mt_wr_addr   (mt_wr_addr),
      .mt_wr_data   (mt_wr_data),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .idle         (ssmap_idle)
  );

  tak_hitbuf u_hitbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush         (dp_flush),
      .sm_valid         (sm_valid),
      .sm_kind          (sm_kind),
      .sm_lane_valid    (sm_lane_valid),
      .sm_data          (sm_data),
      .hb_head_rd_en    (hb_head_rd_en),
      .hb_head_rd_page  (hb_head_rd_page),
      .hb_head_rd_bucket(hb_head_rd_bucket),
      .hb_head_rd_data  (hb_head_rd_data),
      .hb_hit_rd_en     (hb_hit_rd_en),
      .hb_hit_rd_page   (hb_hit_rd_page),
      .hb_hit_rd_addr   (hb_hit_rd_addr),
      .hb_hit_rd_data   (hb_hit_rd_data),
      .page_release     (page_release),
      .idle             (hitbuf_idle)
  );

  assign idle = ingress_idle && ssmap_idle && hitbuf_idle;

endmodule
