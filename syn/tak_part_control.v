// Control partition for layout: CSR block with check-pattern, load port and spy, wired as in tak_top
`include "tak_defs.vh"

module tak_part_control #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // AXI-Lite
    input  wire [                       11:0] s_axil_awaddr,
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [                       31:0] s_axil_wdata,
    input  wire [                        3:0] s_axil_wstrb,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    output wire [                        1:0] s_axil_bresp,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    input  wire [                       11:0] s_axil_araddr,
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    output wire [                       31:0] s_axil_rdata,
    output wire [                        1:0] s_axil_rresp,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    output wire                               irq,
    // Control of the data path
    output wire                               run,
    output wire                               dp_flush,
    output wire                               flush_busy,
    output wire [                       15:0] timeout,
    output wire                               pend_valid,
    output wire                               pend_by_tag,
    output wire [             `TAK_TAG_W-1:0] pend_tag,
    output wire [                       31:0] pend_mode0,
    output wire [                       31:0] pend_mode1,
    output wire [             `TAK_GEN_W-1:0] pend_gen,
    input  wire                               pend_taken,
    input  wire [             `TAK_TAG_W-1:0] taken_tag,
    input  wire [                       31:0] act_mode0,
    input  wire [                       31:0] act_mode1,
    input  wire [             `TAK_GEN_W-1:0] act_gen,
    input  wire [             `TAK_TAG_W-1:0] expected_tag,
    input  wire                               dp_idle,
    input  wire                               mon_flush_busy,
    input  wire                               trk_flush_busy,
    output wire [           `TAK_FLAGS_W-1:0] sticky,
    input  wire                               ee_valid,
    input  wire [             `TAK_TRL_W-1:0] ee_trl,
    input  wire [                        3:0] idle_drops,
    // Check-pattern
    input  wire                               next_ctx,
    output wire                               check_busy,
    output wire                               check_valid,
    output wire [            `TAK_KIND_W-1:0] check_kind,
    output wire [            `TAK_LAYERS-1:0] check_lane_valid,
    output wire [  `TAK_LAYERS*`TAK_SL_W-1:0] check_data,
    input  wire                               check_road_valid,
    input  wire [            `TAK_ROAD_W-1:0] check_road,
    input  wire                               check_road_done,
    // Load port and table writes
    input  wire [                       63:0] s_load_tdata,
    input  wire                               s_load_tlast,
    input  wire                               s_load_tvalid,
    output wire                               s_load_tready,
    output wire                               pat_wr_en,
    output wire [            `TAK_ROAD_W-1:0] pat_wr_addr,
    output wire [         `TAK_PATTERN_W-1:0] pat_wr_data,
    output wire                               mt_wr_en,
    output wire [                       10:0] mt_wr_addr,
    output wire [              `TAK_MT_W-1:0] mt_wr_data,
    output wire                               sec_wr_en,
    output wire [            `TAK_ROAD_W-1:0] sec_wr_addr,
    output wire [          `TAK_SECTOR_W-1:0] sec_wr_data,
    output wire                               cst_wr_en,
    output wire [          `TAK_SECTOR_W-1:0] cst_wr_addr,
    output wire [                        4:0] cst_wr_word,
    output wire [                       63:0] cst_wr_data,
    // Spy taps, with the accepted beats of the output streams
    input  wire [            `TAK_LAYERS-1:0] tap_valid,
    input  wire [         `TAK_LAYERS*32-1:0] tap_data,
    input  wire [ `TAK_LAYERS*`TAK_TAG_W-1:0] tap_tag,
    input  wire [            `TAK_LAYERS-1:0] tap_last,
    input  wire                               mon_valid,
    input  wire [                       31:0] mon_data,
    input  wire                               mon_last,
    input  wire                               trk_valid,
    input  wire [           `TAK_TRACK_W-1:0] trk_data,
    input  wire                               trk_last
);

  wire        load_allow;
  wire        load_open;
  wire        load_flag_hole;
  wire        load_flag_format;
  wire [31:0] freeze_mask;
  wire [ 3:0] spy_tap_sel;
  wire        spy_release;
  wire        spy_rd_req;
  wire [15:0] spy_rd_pos;
  wire [ 3:0] spy_rd_word;
  wire        spy_rd_valid;
  wire [31:0] spy_rd_data;
  wire        spy_frozen;
  wire [ 7:0] spy_fail_tag;
  wire        spy_sel_wrapped;
  wire [15:0] spy_sel_next_pos;
  wire        spy_sel_overwritten;
  wire        spy_sel_missing;
  wire [15:0] spy_sel_fail_pos;

  tak_csr #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .run                (run),
      .dp_flush           (dp_flush),
      .flush_busy         (flush_busy),
      .timeout            (timeout),
      .pend_valid         (pend_valid),
      .pend_by_tag        (pend_by_tag),
      .pend_tag           (pend_tag),
      .pend_mode0         (pend_mode0),
      .pend_mode1         (pend_mode1),
      .pend_gen           (pend_gen),
      .pend_taken         (pend_taken),
      .taken_tag          (taken_tag),
      .act_mode0          (act_mode0),
      .act_mode1          (act_mode1),
      .act_gen            (act_gen),
      .expected_tag       (expected_tag),
      .dp_idle            (dp_idle),
      .mon_flush_busy     (mon_flush_busy),
      .trk_flush_busy     (trk_flush_busy),
      .sticky             (sticky),
      .ee_valid           (ee_valid),
      .ee_trl             (ee_trl),
      .idle_drops         (idle_drops),
      .load_open          (load_open),
      .load_flag_hole     (load_flag_hole),
      .load_flag_format   (load_flag_format),
      .load_allow         (load_allow),
      .next_ctx           (next_ctx),
      .check_busy         (check_busy),
      .check_valid        (check_valid),
      .check_kind         (check_kind),
      .check_lane_valid   (check_lane_valid),
      .check_data         (check_data),
      .check_road_valid   (check_road_valid),
      .check_road         (check_road),
      .check_road_done    (check_road_done),
      .freeze_mask        (freeze_mask),
      .spy_tap_sel        (spy_tap_sel),
      .spy_release        (spy_release),
      .spy_rd_req         (spy_rd_req),
      .spy_rd_pos         (spy_rd_pos),
      .spy_rd_word        (spy_rd_word),
      .spy_rd_valid       (spy_rd_valid),
      .spy_rd_data        (spy_rd_data),
      .spy_frozen         (spy_frozen),
      .spy_fail_tag       (spy_fail_tag),
      .spy_sel_wrapped    (spy_sel_wrapped),
      .spy_sel_next_pos   (spy_sel_next_pos),
      .spy_sel_overwritten(spy_sel_overwritten),
      .spy_sel_missing    (spy_sel_missing),
      .spy_sel_fail_pos   (spy_sel_fail_pos)
  );

  tak_load #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .allow        (load_allow),
      .s_load_tdata (s_load_tdata),
      .s_load_tvalid(s_load_tvalid),
      .s_load_tready(s_load_tready),
      .s_load_tlast (s_load_tlast),
      .open         (load_open),
      .flag_hole    (load_flag_hole),
      .flag_format  (load_flag_format),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .mt_wr_en     (mt_wr_en),
      .mt_wr_addr   (mt_wr_addr),
      .mt_wr_data   (mt_wr_data),
      .sec_wr_en    (sec_wr_en),
      .sec_wr_addr  (sec_wr_addr),
      .sec_wr_data  (sec_wr_data),
      .cst_wr_en    (cst_wr_en),
      .cst_wr_addr  (cst_wr_addr),
      .cst_wr_word  (cst_wr_word),
      .cst_wr_data  (cst_wr_data)
  );

  tak_spy u_spy (
      .clk            (clk),
      .rst_n          (rst_n),
      .hit_valid      (tap_valid),
      .hit_data       (tap_data),
      .hit_tag        (tap_tag),
      .hit_last       (tap_last),
      .mon_valid      (mon_valid),
      .mon_data       (mon_data),
      .mon_last       (mon_last),
      .trk_valid      (trk_valid),
      .trk_data       (trk_data),
      .trk_last       (trk_last),
      .freeze_mask    (freeze_mask),
      .tap_sel        (spy_tap_sel),
      .spy_release    (spy_release),
      .rd_req         (spy_rd_req),
      .rd_pos         (spy_rd_pos),
      .rd_word        (spy_rd_word),
      .rd_valid       (spy_rd_valid),
      .rd_data        (spy_rd_data),
      .frozen         (spy_frozen),
      .fail_tag       (spy_fail_tag),
      .sel_wrapped    (spy_sel_wrapped),
      .sel_next_pos   (spy_sel_next_pos),
      .sel_overwritten(spy_sel_overwritten),
      .sel_missing    (spy_sel_missing),
      .sel_fail_pos   (spy_sel_fail_pos)
  );

endmodule
