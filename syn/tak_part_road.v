// Road-path partition for layout: tak_penc at the full-size bank interface, the road warrior, the
// monitor formatter, the combination builder and duplicate removal, wired as in tak_top
`include "tak_defs.vh"

module tak_part_road #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512,
    // Derived, never overridden
    parameter ADDR_W        = $clog2(BANK_PATTERNS)
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   dp_flush,
    output wire                                   idle,
    // Bank contexts and leaf encoders
    input  wire [                            1:0] ctx_done,
    input  wire                                   fire_valid,
    input  wire [              2*`TAK_DESC_W-1:0] ctx_desc,
    input  wire [               2*`TAK_TRL_W-1:0] ctx_trl,
    output wire                                   rd_ctx,
    output wire [                            1:0] ctx_read,
    output wire [                            1:0] ctx_release,
    input  wire [                  NUM_BANKS-1:0] cand_valid,
    input  wire [           NUM_BANKS*ADDR_W-1:0] cand_index,
    input  wire [    NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap,
    output wire                                   leaf_load,
    output wire [                  NUM_BANKS-1:0] leaf_take,
    // Check-pattern roads
    output wire                                   chk_valid,
    output wire [                `TAK_ROAD_W-1:0] chk_road,
    output wire                                   chk_done,
    output wire [                            1:0] chk_release,
    // Table writes
    input  wire                                   pat_wr_en,
    input  wire [                `TAK_ROAD_W-1:0] pat_wr_addr,
    input  wire [             `TAK_PATTERN_W-1:0] pat_wr_data,
    input  wire                                   sec_wr_en,
    input  wire [                `TAK_ROAD_W-1:0] sec_wr_addr,
    input  wire [              `TAK_SECTOR_W-1:0] sec_wr_data,
    // Monitor stream
    output wire [                           31:0] m_mon_tdata,
    output wire                                   m_mon_tvalid,
    input  wire                                   m_mon_tready,
    output wire                                   m_mon_tlast,
    output wire                                   mon_flush_busy,
    // Hit buffer read ports
    output wire [                `TAK_LAYERS-1:0] hb_head_rd_en,
    output wire [                `TAK_LAYERS-1:0] hb_head_rd_page,
    output wire [  `TAK_LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket,
    input  wire [ `TAK_LAYERS*`TAK_HB_HEAD_W-1:0] hb_head_rd_data,
    output wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_en,
    output wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_page,
    output wire [  `TAK_LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr,
    input  wire [`TAK_LAYERS*2*`TAK_HB_HIT_W-1:0] hb_hit_rd_data,
    output wire [                            1:0] page_release,
    // Combinations to the fitter
    output wire                                   ch_valid,
    input  wire                                   ch_ready,
    output wire                                   ch_first,
    output wire                                   ch_last,
    output wire [             `TAK_CH_ROAD_W-1:0] ch_road,
    output wire [                `TAK_LAYERS-1:0] ch_hit_valid,
    output wire [  `TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    output wire                                   cc_valid,
    input  wire                                   cc_ready,
    output wire [                `TAK_KIND_W-1:0] cc_kind,
    output wire [             `TAK_CC_DATA_W-1:0] cc_data,
    // Tracks from the fitter and the track stream
    input  wire [                            1:0] fd_valid,
    output wire [                            1:0] fd_ready,
    input  wire [              2*`TAK_KIND_W-1:0] fd_kind,
    input  wire [             2*`TAK_TRACK_W-1:0] fd_data,
    output wire [               `TAK_TRACK_W-1:0] m_track_tdata,
    output wire                                   m_track_tvalid,
    input  wire                                   m_track_tready,
    output wire                                   m_track_tlast,
    input  wire [               `TAK_FLAGS_W-1:0] sticky,
    output wire                                   ee_valid,
    output wire [                 `TAK_TRL_W-1:0] ee_trl,
    output wire                                   trk_flush_busy
);

  wire                        pe_valid;
  wire                        pe_ready;
  wire [     `TAK_KIND_W-1:0] pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] pe_data;
  wire                        rc_valid;
  wire                        rc_ready;
  wire [     `TAK_KIND_W-1:0] rc_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] rc_data;
  wire                        rm_valid;
  wire                        rm_ready;
  wire [     `TAK_KIND_W-1:0] rm_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] rm_data;
  wire                        penc_idle;
  wire                        rw_idle;
  wire                        mon_idle;
  wire                        comb_idle;
  wire                        dedup_idle;

  tak_penc #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_penc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush   (dp_flush),
      .idle       (penc_idle),
      .ctx_done   (ctx_done),
      .fire_valid (fire_valid),
      .ctx_desc   (ctx_desc),
      .ctx_trl    (ctx_trl),
      .rd_ctx     (rd_ctx),
      .ctx_read   (ctx_read),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .leaf_load  (leaf_load),
      .leaf_take  (leaf_take),
      .pe_valid   (pe_valid),
      .pe_ready   (pe_ready),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .ctx_release(ctx_release),
      .chk_valid  (chk_valid),
      .chk_road   (chk_road),
      .chk_done   (chk_done),
      .chk_release(chk_release)
  );

  tak_rw u_rw (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush   (dp_flush),
      .idle       (rw_idle),
      .pat_wr_en  (pat_wr_en),
      .pat_wr_addr(pat_wr_addr),
      .pat_wr_data(pat_wr_data),
      .pe_valid   (pe_valid),
      .pe_ready   (pe_ready),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .rc_valid   (rc_valid),
      .rc_ready   (rc_ready),
      .rc_kind    (rc_kind),
      .rc_data    (rc_data),
      .rm_valid   (rm_valid),
      .rm_ready   (rm_ready),
      .rm_kind    (rm_kind),
      .rm_data    (rm_data)
  );

  tak_mon u_mon (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .idle          (mon_idle),
      .rm_valid      (rm_valid),
      .rm_ready      (rm_ready),
      .rm_kind       (rm_kind),
      .rm_data       (rm_data),
      .m_mon_tdata   (m_mon_tdata),
      .m_mon_tvalid  (m_mon_tvalid),
      .m_mon_tready  (m_mon_tready),
      .m_mon_tlast   (m_mon_tlast),
      .mon_flush_busy(mon_flush_busy)
  );

  tak_comb u_comb (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush         (dp_flush),
      .rc_valid         (rc_valid),
      .rc_ready         (rc_ready),
      .rc_kind          (rc_kind),
      .rc_data          (rc_data),
      .sec_wr_en        (sec_wr_en),
      .sec_wr_addr      (sec_wr_addr),
      .sec_wr_data      (sec_wr_data),
      .hb_head_rd_en    (hb_head_rd_en),
      .hb_head_rd_page  (hb_head_rd_page),
      .hb_head_rd_bucket(hb_head_rd_bucket),
      .hb_head_rd_data  (hb_head_rd_data),
      .hb_hit_rd_en     (hb_hit_rd_en),
      .hb_hit_rd_page   (hb_hit_rd_page),
      .hb_hit_rd_addr   (hb_hit_rd_addr),
      .hb_hit_rd_data   (hb_hit_rd_data),
      .ch_valid         (ch_valid),
      .ch_ready         (ch_ready),
      .ch_first         (ch_first),
      .ch_last          (ch_last),
      .ch_road          (ch_road),
      .ch_hit_valid     (ch_hit_valid),
      .ch_hit           (ch_hit),
      .cc_valid         (cc_valid),
      .cc_ready         (cc_ready),
      .cc_kind          (cc_kind),
      .cc_data          (cc_data),
      .page_release     (page_release),
      .idle             (comb_idle)
  );

  tak_dedup u_dedup (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .idle          (dedup_idle),
      .fd_valid      (fd_valid),
      .fd_ready      (fd_ready),
      .fd_kind       (fd_kind),
      .fd_data       (fd_data),
      .m_track_tdata (m_track_tdata),
      .m_track_tvalid(m_track_tvalid),
      .m_track_tready(m_track_tready),
      .m_track_tlast (m_track_tlast),
      .sticky        (sticky),
      .ee_valid      (ee_valid),
      .ee_trl        (ee_trl),
      .trk_flush_busy(trk_flush_busy)
  );

  assign idle = penc_idle && rw_idle && mon_idle && comb_idle && dedup_idle;

endmodule
