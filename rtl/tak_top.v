`include "tak_defs.vh"

// Tacking-AM top level. Hits enter on eight layer streams, pass the ingress
// and the superstrip map into the pattern bank and the hit buffer, and the
// fired roads are read out, thinned by the road warrior, expanded into hit
// combinations, fitted and thinned again before they leave on m_track. Roads
// also leave on m_mon, merged with those of the upstream chip on s_chain,
// and the CSR block owns control, loading and counters.
module tak_top #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`TAK_LAYERS*32-1:0] s_hit_tdata,
    input  wire [ `TAK_LAYERS*8-1:0] s_hit_tuser,
    input  wire [   `TAK_LAYERS-1:0] s_hit_tlast,
    input  wire [   `TAK_LAYERS-1:0] s_hit_tvalid,
    output wire [   `TAK_LAYERS-1:0] s_hit_tready,
    output wire [  `TAK_TRACK_W-1:0] m_track_tdata,
    output wire                      m_track_tlast,
    output wire                      m_track_tvalid,
    input  wire                      m_track_tready,
    output wire [              31:0] m_mon_tdata,
    output wire                      m_mon_tlast,
    output wire                      m_mon_tvalid,
    input  wire                      m_mon_tready,
    input  wire [              31:0] s_chain_tdata,
    input  wire                      s_chain_tlast,
    input  wire                      s_chain_tvalid,
    output wire                      s_chain_tready,
    input  wire [              63:0] s_load_tdata,
    input  wire                      s_load_tlast,
    input  wire                      s_load_tvalid,
    output wire                      s_load_tready,
    input  wire [              11:0] s_axil_awaddr,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [              11:0] s_axil_araddr,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire                      irq
);

  // Control. Every unit registers its own copy of run and the flush from these.
  wire run_next;
  wire dp_flush_next;
  wire flush_busy_next;
  wire [15:0] timeout;
  wire pend_valid;
  wire pend_by_tag;
  wire [`TAK_TAG_W-1:0] pend_tag;
  wire [31:0] pend_mode0;
  wire [31:0] pend_mode1;
  wire [`TAK_GEN_W-1:0] pend_gen;
  wire pend_taken;
  wire [`TAK_TAG_W-1:0] taken_tag;
  wire [31:0] act_mode0;
  wire [31:0] act_mode1;
  wire [`TAK_GEN_W-1:0] act_gen;
  wire [`TAK_TAG_W-1:0] expected_tag;
  wire [3:0] idle_drops;
  wire [`TAK_FLAGS_W-1:0] sticky;
  wire ee_valid;
  wire [`TAK_TRL_W-1:0] ee_trl;
  wire chain_flush_busy;
  wire trk_flush_busy;
  wire [1:0] ctx_release;
  wire [1:0] page_release;

  // Road chaining
  wire run_start;
  wire [`TAK_CH_W-1:0] chain_setting;
  wire [`TAK_CHAIN_TIMEOUT_W-1:0] chain_timeout;
  wire level_clear;
  wire chain_lost;
  wire chain_joined;
  wire chain_frame_open;
  wire [15:0] chain_local_peak;
  wire [15:0] chain_up_peak;
  wire [1:0] chain_drop_count;
  wire chain_idle_drop;
  wire m_mon_upstream;

  // Check-pattern and the self-test
  wire bank_held;
  wire selftest_busy;
  wire selftest_clear;
  wire next_ctx;
  wire check_valid;
  wire [`TAK_KIND_W-1:0] check_kind;
  wire [`TAK_LAYERS-1:0] check_lane_valid;
  wire [`TAK_LAYERS*`TAK_SL_W-1:0] check_data;
  wire check_road_valid;
  wire [`TAK_ROAD_W-1:0] check_road;
  wire check_road_done;
  wire [1:0] check_release;

  // Pattern copy
  wire copy_walk_busy;
  wire copy_rd_en;
  wire [`TAK_ROAD_W-1:0] copy_rd_addr;
  wire [`TAK_PATTERN_W-1:0] copy_rd_data;

  // Spy
  wire [`TAK_LAYERS-1:0] tap_valid;
  wire [`TAK_LAYERS*32-1:0] tap_data;
  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_tag;
  wire [`TAK_LAYERS-1:0] tap_last;
  wire [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_event;
  wire [`TAK_LAYERS-1:0] tap_first;
  wire [31:0] freeze_mask;
  wire [3:0] spy_tap_sel;
  wire spy_release;
  wire spy_rd_req;
  wire [15:0] spy_rd_pos;
  wire [3:0] spy_rd_word;
  wire spy_rd_valid;
  wire [31:0] spy_rd_data;
  wire spy_frozen;
  wire [7:0] spy_fail_tag;
  wire spy_sel_wrapped;
  wire [15:0] spy_sel_next_pos;
  wire spy_sel_overwritten;
  wire spy_sel_missing;
  wire [15:0] spy_sel_fail_pos;

  // Unit idle bits
  wire ingress_idle;
  wire ingress_events_idle;
  wire ssmap_idle;
  wire hitbuf_idle;
  wire bank_idle;
  wire penc_idle;
  wire rw_idle;
  wire mon_idle;
  wire comb_idle;
  wire fit_idle;
  wire dedup_idle;
  wire chain_idle;
  wire dp_idle = ingress_idle && ssmap_idle && hitbuf_idle && bank_idle && penc_idle && rw_idle &&
      mon_idle && comb_idle && fit_idle && dedup_idle;
  wire block_idle = dp_idle && chain_idle;


  // Load ports
  wire load_allow;
  wire load_open;
  wire load_flag_hole;
  wire load_flag_format;
  wire pat_wr_en;
  wire [`TAK_ROAD_W-1:0] pat_wr_addr;
  wire [`TAK_PATTERN_W-1:0] pat_wr_data;
  wire mt_wr_en;
  wire [10:0] mt_wr_addr;
  wire [`TAK_MT_W-1:0] mt_wr_data;
  wire sec_wr_en;
  wire [`TAK_ROAD_W-1:0] sec_wr_addr;
  wire [`TAK_SECTOR_W-1:0] sec_wr_data;
  wire cst_wr_en;
  wire [`TAK_SECTOR_W-1:0] cst_wr_addr;
  wire [4:0] cst_wr_word;
  wire [63:0] cst_wr_data;

  // Hit bus, ingress to ssmap
  wire ig_valid;
  wire [`TAK_KIND_W-1:0] ig_kind;
  wire [`TAK_LAYERS-1:0] ig_lane_valid;
  wire [`TAK_LAYERS*`TAK_IL_W-1:0] ig_data;

  // Hit bus, ssmap to bank and hitbuf
  wire sm_valid;
  wire [`TAK_KIND_W-1:0] sm_kind;
  wire [`TAK_LAYERS-1:0] sm_lane_valid;
  wire [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data;

  // Hitbuf read ports
  wire [`TAK_LAYERS-1:0] hb_head_rd_en;
  wire [`TAK_LAYERS-1:0] hb_head_rd_page;
  wire [`TAK_LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket;
  wire [`TAK_LAYERS*`TAK_HB_HEAD_W-1:0] hb_head_rd_data;
  wire [2*`TAK_LAYERS-1:0] hb_hit_rd_en;
  wire [2*`TAK_LAYERS-1:0] hb_hit_rd_page;
  wire [2*`TAK_LAYERS*`TAK_HIDX_W-1:0] hb_hit_rd_addr;
  wire [2*`TAK_LAYERS*`TAK_HB_HIT_W-1:0] hb_hit_rd_data;

  // Bank to penc
  localparam BANK_ADDR_W = $clog2(BANK_PATTERNS);
  wire [1:0] ctx_done;
  wire fire_valid;
  wire [2*`TAK_DESC_W-1:0] ctx_desc;
  wire [2*`TAK_TRL_W-1:0] ctx_trl;
  wire rd_ctx;
  wire [1:0] ctx_read;
  wire [NUM_BANKS-1:0] cand_valid;
  wire [NUM_BANKS*BANK_ADDR_W-1:0] cand_index;
  wire [NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap;
  wire leaf_load;
  wire [NUM_BANKS-1:0] leaf_take;

  // Roads, penc to rw
  wire pe_valid;
  wire pe_ready;
  wire [`TAK_KIND_W-1:0] pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] pe_data;

  // Roads, rw to comb and to the monitor formatter
  wire rc_valid;
  wire rc_ready;
  wire [`TAK_KIND_W-1:0] rc_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] rc_data;
  wire rm_valid;
  wire rm_ready;
  wire [`TAK_KIND_W-1:0] rm_kind;

  // Local events from the ingress to the monitor formatter. Check-pattern, the self-test and
  // pattern writes also keep the bank and penc busy, but they send no monitor word, so a stopped
  // chip counts the events it started instead of looking at the idle outputs of those units.
  localparam EVENTS_W = 3;
  reg [EVENTS_W-1:0] events_reg;
  wire event_in = ig_valid && (ig_kind == `TAK_K_HDR);
  wire event_out = rm_valid && rm_ready && (rm_kind == `TAK_K_TRL);
  wire datapath_empty = ingress_events_idle && (events_reg == {EVENTS_W{1'b0}}) && mon_idle;

  // Copy of dp_flush for the count
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      events_reg <= {EVENTS_W{1'b0}};
    end else begin
      events_reg <= events_reg + {{(EVENTS_W - 1) {1'b0}}, event_in} -
          {{(EVENTS_W - 1) {1'b0}}, event_out};
    end
  end
  wire [`TAK_ROAD_ITEM_W-1:0] rm_data;

  // Local monitor words, tak_mon to the merge
  wire local_valid;
  wire local_ready;
  wire [31:0] local_data;
  wire local_up;

  // Comb to fit
  wire ch_valid;
  wire ch_ready;
  wire ch_first;
  wire ch_last;
  wire [`TAK_CH_ROAD_W-1:0] ch_road;
  wire [`TAK_LAYERS-1:0] ch_hit_valid;
  wire [`TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit;
  wire cc_valid;
  wire cc_ready;
  wire [`TAK_KIND_W-1:0] cc_kind;
  wire [`TAK_CC_DATA_W-1:0] cc_data;

  // Fit to dedup
  wire [1:0] fd_valid;
  wire [1:0] fd_ready;
  wire [2*`TAK_KIND_W-1:0] fd_kind;
  wire [2*`TAK_TRACK_W-1:0] fd_data;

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
      .run_next           (run_next),
      .dp_flush_next      (dp_flush_next),
      .flush_busy_next    (flush_busy_next),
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
      .dp_idle            (block_idle),
      .mon_flush_busy     (chain_flush_busy),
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
      .bank_held          (bank_held),
      .selftest_busy      (selftest_busy),
      .selftest_clear     (selftest_clear),
      .check_valid        (check_valid),
      .check_kind         (check_kind),
      .check_lane_valid   (check_lane_valid),
      .check_data         (check_data),
      .check_road_valid   (check_road_valid),
      .check_road         (check_road),
      .check_road_done    (check_road_done),
      .copy_walk_busy     (copy_walk_busy),
      .copy_rd_en         (copy_rd_en),
      .copy_rd_addr       (copy_rd_addr),
      .copy_rd_data       (copy_rd_data),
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
      .spy_sel_fail_pos   (spy_sel_fail_pos),
      .run_start          (run_start),
      .chain_setting      (chain_setting),
      .chain_timeout      (chain_timeout),
      .level_clear        (level_clear),
      .chain_lost         (chain_lost),
      .chain_joined       (chain_joined),
      .chain_frame_open   (chain_frame_open),
      .chain_local_peak   (chain_local_peak),
      .chain_up_peak      (chain_up_peak),
      .chain_drop_count   (chain_drop_count),
      .chain_idle_drop    (chain_idle_drop),
      .mon_valid          (m_mon_tvalid && m_mon_tready),
      .mon_data           (m_mon_tdata),
      .mon_last           (m_mon_tlast),
      .mon_upstream       (m_mon_upstream)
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

  // Event path
  tak_ingress u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .timeout        (timeout),
      .s_hit_tdata    (s_hit_tdata),
      .s_hit_tuser    (s_hit_tuser),
      .s_hit_tlast    (s_hit_tlast),
      .s_hit_tvalid   (s_hit_tvalid),
      .s_hit_tready   (s_hit_tready),
      .pend_valid     (pend_valid),
      .pend_by_tag    (pend_by_tag),
      .pend_tag       (pend_tag),
      .pend_mode0     (pend_mode0),
      .pend_mode1     (pend_mode1),
      .pend_gen       (pend_gen),
      .pend_taken     (pend_taken),
      .taken_tag      (taken_tag),
      .act_mode0      (act_mode0),
      .act_mode1      (act_mode1),
      .act_gen        (act_gen),
      .expected_tag   (expected_tag),
      .chain_setting  (chain_setting),
      .ctx_release    (ctx_release),
      .page_release   (page_release),
      .idle_drops     (idle_drops),
      .bank_held      (bank_held),
      .next_ctx       (next_ctx),
      .tap_valid      (tap_valid),
      .tap_data       (tap_data),
      .tap_tag        (tap_tag),
      .tap_last       (tap_last),
      .tap_event      (tap_event),
      .tap_first      (tap_first),
      .ig_valid       (ig_valid),
      .ig_kind        (ig_kind),
      .ig_lane_valid  (ig_lane_valid),
      .ig_data        (ig_data),
      .idle           (ingress_idle),
      .events_idle    (ingress_events_idle)
  );

  tak_ssmap u_ssmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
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
      .dp_flush_next    (dp_flush_next),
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

  // The bank takes the check beats while check-pattern or the self-test holds it, when SM is quiet
  wire bank_valid = bank_held ? check_valid : sm_valid;
  wire [`TAK_KIND_W-1:0] bank_kind = bank_held ? check_kind : sm_kind;
  wire [`TAK_LAYERS-1:0] bank_lane_valid = bank_held ? check_lane_valid : sm_lane_valid;
  wire [`TAK_LAYERS*`TAK_SL_W-1:0] bank_data = bank_held ? check_data : sm_data;
  wire [1:0] bank_release = ctx_release | check_release;

  tak_bank #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_clear(selftest_clear),
      .idle          (bank_idle),
      .sm_valid      (bank_valid),
      .sm_kind       (bank_kind),
      .sm_lane_valid (bank_lane_valid),
      .sm_data       (bank_data),
      .pat_wr_en     (pat_wr_en),
      .pat_wr_addr   (pat_wr_addr),
      .pat_wr_data   (pat_wr_data),
      .ctx_done      (ctx_done),
      .fire_valid    (fire_valid),
      .ctx_desc      (ctx_desc),
      .ctx_trl       (ctx_trl),
      .rd_ctx        (rd_ctx),
      .ctx_read      (ctx_read),
      .ctx_release   (bank_release),
      .cand_valid    (cand_valid),
      .cand_index    (cand_index),
      .cand_bitmap   (cand_bitmap),
      .leaf_load     (leaf_load),
      .leaf_take     (leaf_take)
  );

  tak_penc #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_penc (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_busy (selftest_busy),
      .selftest_clear(selftest_clear),
      .idle          (penc_idle),
      .ctx_done      (ctx_done),
      .fire_valid    (fire_valid),
      .ctx_desc      (ctx_desc),
      .ctx_trl       (ctx_trl),
      .rd_ctx        (rd_ctx),
      .ctx_read      (ctx_read),
      .cand_valid    (cand_valid),
      .cand_index    (cand_index),
      .cand_bitmap   (cand_bitmap),
      .leaf_load     (leaf_load),
      .leaf_take     (leaf_take),
      .pe_valid      (pe_valid),
      .pe_ready      (pe_ready),
      .pe_kind       (pe_kind),
      .pe_data       (pe_data),
      .ctx_release   (ctx_release),
      .chk_valid     (check_road_valid),
      .chk_road      (check_road),
      .chk_done      (check_road_done),
      .chk_release   (check_release)
  );

  tak_rw #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_rw (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle         (rw_idle),
      .walk_busy    (copy_walk_busy),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .copy_rd_en   (copy_rd_en),
      .copy_rd_addr (copy_rd_addr),
      .copy_rd_data (copy_rd_data),
      .pe_valid     (pe_valid),
      .pe_ready     (pe_ready),
      .pe_kind      (pe_kind),
      .pe_data      (pe_data),
      .rc_valid     (rc_valid),
      .rc_ready     (rc_ready),
      .rc_kind      (rc_kind),
      .rc_data      (rc_data),
      .rm_valid     (rm_valid),
      .rm_ready     (rm_ready),
      .rm_kind      (rm_kind),
      .rm_data      (rm_data)
  );

  tak_mon u_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle         (mon_idle),
      .rm_valid     (rm_valid),
      .rm_ready     (rm_ready),
      .rm_kind      (rm_kind),
      .rm_data      (rm_data),
      .local_valid  (local_valid),
      .local_ready  (local_ready),
      .local_data   (local_data),
      .local_up     (local_up)
  );

  // Merge with the upstream chip
  tak_chain u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .run_start      (run_start),
      .active_setting (chain_setting),
      .timeout        (chain_timeout),
      .level_clear    (level_clear),
      .datapath_empty (datapath_empty),
      .local_valid    (local_valid),
      .local_ready    (local_ready),
      .local_data     (local_data),
      .local_up       (local_up),
      .s_chain_tdata  (s_chain_tdata),
      .s_chain_tlast  (s_chain_tlast),
      .s_chain_tvalid (s_chain_tvalid),
      .s_chain_tready (s_chain_tready),
      .m_mon_tdata    (m_mon_tdata),
      .m_mon_tlast    (m_mon_tlast),
      .m_mon_tvalid   (m_mon_tvalid),
      .m_mon_tready   (m_mon_tready),
      .m_mon_upstream (m_mon_upstream),
      .idle           (chain_idle),
      .flush_busy     (chain_flush_busy),
      .lost           (chain_lost),
      .joined         (chain_joined),
      .frame_open     (chain_frame_open),
      .local_peak     (chain_local_peak),
      .up_peak        (chain_up_peak),
      .drop_count     (chain_drop_count),
      .idle_drop      (chain_idle_drop)
  );

  tak_comb u_comb (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_flush_next    (dp_flush_next),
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

  tak_fit u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle         (fit_idle),
      .ch_valid     (ch_valid),
      .ch_ready     (ch_ready),
      .ch_first     (ch_first),
      .ch_last      (ch_last),
      .ch_road      (ch_road),
      .ch_hit_valid (ch_hit_valid),
      .ch_hit       (ch_hit),
      .cc_valid     (cc_valid),
      .cc_ready     (cc_ready),
      .cc_kind      (cc_kind),
      .cc_data      (cc_data),
      .cst_wr_en    (cst_wr_en),
      .cst_wr_addr  (cst_wr_addr),
      .cst_wr_word  (cst_wr_word),
      .cst_wr_data  (cst_wr_data),
      .fd_valid     (fd_valid),
      .fd_ready     (fd_ready),
      .fd_kind      (fd_kind),
      .fd_data      (fd_data)
  );

  tak_dedup u_dedup (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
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

  // Spy on the popped layer words and the beats accepted at the ports
  tak_spy u_spy (
      .clk            (clk),
      .rst_n          (rst_n),
      .hit_valid      (tap_valid),
      .hit_data       (tap_data),
      .hit_tag        (tap_tag),
      .hit_last       (tap_last),
      .hit_event      (tap_event),
      .hit_first      (tap_first),
      .mon_valid      (m_mon_tvalid && m_mon_tready),
      .mon_data       (m_mon_tdata),
      .mon_last       (m_mon_tlast),
      .trk_valid      (m_track_tvalid && m_track_tready),
      .trk_data       (m_track_tdata),
      .trk_last       (m_track_tlast),
      .chain_valid    (s_chain_tvalid && s_chain_tready),
      .chain_data     (s_chain_tdata),
      .chain_last     (s_chain_tlast),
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
