// Bank and penc of one bank of BANK_PATTERNS patterns, with the state the miter compares
`include "tak_defs.vh"

module tak_bank_side #(
    parameter BANK_PATTERNS = 2,
    parameter ADDR_W        = $clog2(BANK_PATTERNS)
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 dp_flush_next,
    input  wire                                 sm_valid,
    input  wire [              `TAK_KIND_W-1:0] sm_kind,
    input  wire [              `TAK_LAYERS-1:0] sm_lane_valid,
    input  wire [    `TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input  wire                                 pat_wr_en,
    input  wire [              `TAK_ROAD_W-1:0] pat_wr_addr,
    input  wire [           `TAK_PATTERN_W-1:0] pat_wr_data,
    input  wire                                 pe_ready,
    // Ports of the partition
    output wire                                 bank_idle,
    output wire                                 penc_idle,
    output wire                                 pe_valid,
    output wire [              `TAK_KIND_W-1:0] pe_kind,
    output wire [         `TAK_ROAD_ITEM_W-1:0] pe_data,
    output wire [                          1:0] ctx_release,
    output wire                                 chk_valid,
    output wire [              `TAK_ROAD_W-1:0] chk_road,
    output wire                                 chk_done,
    output wire [                          1:0] chk_release,
    // State that the two copies share, zero-padded
    output wire [                       4095:0] same,
    // Tree stages, end markers and readout control
    output wire [              `TAK_LAYERS-1:0] bank_hit,
    output wire                                 bank_init,
    output wire                                 bank_ctx,
    output wire [              `TAK_LAYERS-1:0] group_hit,
    output wire                                 group_init,
    output wire                                 group_ctx,
    output wire                                 top_init,
    output wire                                 top_end,
    output wire                                 top_ctx,
    output wire                                 bank_end,
    output wire                                 bank_end_ctx,
    output wire                                 group_end,
    output wire                                 group_end_ctx,
    output wire                                 load_ctx,
    output wire [                          1:0] ctx_done,
    output wire                                 rd_ctx,
    output wire                                 bank_rd_ctx,
    output wire                                 stage_rd_ctx,
    output wire                                 group_rd_ctx,
    output wire [                          1:0] settle,
    output wire [                          1:0] state,
    output wire [                          1:0] fill,
    output wire                                 slice_load,
    output wire                                 leaf_valid,
    output wire                                 head_valid,
    output wire                                 tail_valid,
    output wire [                          1:0] fifo_rd,
    output wire [                          1:0] fifo_wr,
    // Match, kill and fired flops, and the leaf candidate
    output wire [BANK_PATTERNS*`TAK_LAYERS-1:0] match0,
    output wire [BANK_PATTERNS*`TAK_LAYERS-1:0] match1,
    output wire [            BANK_PATTERNS-1:0] kill0,
    output wire [            BANK_PATTERNS-1:0] kill1,
    output wire [            BANK_PATTERNS-1:0] fired,
    output wire [                   ADDR_W-1:0] leaf_index,
    output wire [            `TAK_BITMAP_W-1:0] leaf_bitmap,
    output wire [            BANK_PATTERNS-1:0] leaf_onehot
);

  wire [BANK_PATTERNS*`TAK_PATTERN_W-1:0] words;
  wire [               BANK_PATTERNS-1:0] enables;

  tak_bank_penc_fv #(
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .selftest_busy(1'b0),
      .selftest_clear(1'b0),
      .bank_idle    (bank_idle),
      .penc_idle    (penc_idle),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .ctx_done     (ctx_done),
      .rd_ctx       (rd_ctx),
      .ctx_read     (),
      .pe_valid     (pe_valid),
      .pe_ready     (pe_ready),
      .pe_kind      (pe_kind),
      .pe_data      (pe_data),
      .ctx_release  (ctx_release),
      .chk_valid    (chk_valid),
      .chk_road     (chk_road),
      .chk_done     (chk_done),
      .chk_release  (chk_release)
  );

  // Every flop that the mutants of the tree stages leave alone
  assign same = {
    u_dut.u_bank.desc0_reg,
    u_dut.u_bank.desc1_reg,
    u_dut.u_bank.trl0_reg,
    u_dut.u_bank.trl1_reg,
    u_dut.u_bank.load_ctx_reg,
    u_dut.u_bank.ctx_busy_reg,
    u_dut.u_bank.ctx_done_reg,
    u_dut.u_bank.top_hit_reg,
    u_dut.u_bank.top_init_reg,
    u_dut.u_bank.top_end_reg,
    u_dut.u_bank.top_wr_reg,
    u_dut.u_bank.top_ctx_reg,
    u_dut.u_bank.top_bank_reg,
    u_dut.u_bank.top_addr_reg,
    u_dut.u_bank.top_payload_reg,
    u_dut.u_bank.bank_end_reg,
    u_dut.u_bank.bank_end_ctx_reg,
    u_dut.u_bank.bank_busy_reg,
    u_dut.u_bank.group_end_reg,
    u_dut.u_bank.group_end_ctx_reg,
    u_dut.u_bank.group_busy_reg,
    u_dut.u_bank.rd_ctx_reg,
    u_dut.u_bank.rd_threshold_reg,
    u_dut.u_bank.rd_required_reg,
    u_dut.u_bank.rd_active_reg,
    u_dut.u_bank.settle_reg,
    u_dut.u_bank.g_bank[0].u_slice.load_reg,
    u_dut.u_bank.g_bank[0].u_slice.head_valid_reg,
    u_dut.u_bank.g_bank[0].u_slice.head_index_reg,
    u_dut.u_bank.g_bank[0].u_slice.head_bitmap_reg,
    u_dut.u_bank.g_bank[0].u_slice.tail_valid_reg,
    u_dut.u_bank.g_bank[0].u_slice.tail_index_reg,
    u_dut.u_bank.g_bank[0].u_slice.tail_bitmap_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.wr_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.addr_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.payload_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.rd_ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.threshold_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.required_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.active_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.wr_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.addr_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.payload_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.rd_ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.threshold_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.required_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.active_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.valid_reg,
    words,
    enables,
    u_dut.u_penc.state_reg,
    u_dut.u_penc.fill_reg,
    u_dut.u_penc.rd_ctx_reg,
    u_dut.u_penc.count_reg,
    u_dut.u_penc.release_reg,
    u_dut.u_penc.chk_valid_reg,
    u_dut.u_penc.chk_road_reg,
    u_dut.u_penc.chk_release_reg,
    u_dut.u_penc.u_out.mem_reg[0],
    u_dut.u_penc.u_out.mem_reg[1],
    u_dut.u_penc.u_out.mem_reg[2],
    u_dut.u_penc.u_out.count_reg,
    u_dut.u_penc.u_out.rd_ptr_reg,
    u_dut.u_penc.u_out.wr_ptr_reg
  };

  genvar p;
  generate
    for (p = 0; p < BANK_PATTERNS; p = p + 1) begin : g_pattern
      assign words[p*`TAK_PATTERN_W+:`TAK_PATTERN_W] =
          u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.word_reg;
      assign enables[p] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.enable_reg;
      assign match0[p*`TAK_LAYERS+:`TAK_LAYERS] =
          u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.match0_reg;
      assign match1[p*`TAK_LAYERS+:`TAK_LAYERS] =
          u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.match1_reg;
      assign kill0[p] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.kill0_reg;
      assign kill1[p] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.kill1_reg;
      assign fired[p] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[p].u_pattern.fired_reg;
    end
  endgenerate

  assign bank_hit      = u_dut.u_bank.g_bank[0].u_slice.u_stage.hit_reg;
  assign bank_init     = u_dut.u_bank.g_bank[0].u_slice.u_stage.init_reg;
  assign bank_ctx      = u_dut.u_bank.g_bank[0].u_slice.u_stage.ctx_reg;
  assign group_hit     = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.hit_reg;
  assign group_init    = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.init_reg;
  assign group_ctx     = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.ctx_reg;
  assign top_init      = u_dut.u_bank.top_init_reg;
  assign top_end       = u_dut.u_bank.top_end_reg;
  assign top_ctx       = u_dut.u_bank.top_ctx_reg;
  assign bank_end      = u_dut.u_bank.bank_end_reg;
  assign bank_end_ctx  = u_dut.u_bank.bank_end_ctx_reg;
  assign group_end     = u_dut.u_bank.group_end_reg;
  assign group_end_ctx = u_dut.u_bank.group_end_ctx_reg;
  assign load_ctx      = u_dut.u_bank.load_ctx_reg;
  assign bank_rd_ctx   = u_dut.u_bank.rd_ctx_reg;
  assign stage_rd_ctx  = u_dut.u_bank.g_bank[0].u_slice.u_stage.rd_ctx_reg;
  assign group_rd_ctx  = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.rd_ctx_reg;
  assign settle        = u_dut.u_bank.settle_reg;
  assign state         = u_dut.u_penc.state_reg;
  assign fill          = u_dut.u_penc.fill_reg;
  assign fifo_rd       = u_dut.u_penc.u_out.rd_ptr_reg;
  assign fifo_wr       = u_dut.u_penc.u_out.wr_ptr_reg;
  assign slice_load    = u_dut.u_bank.g_bank[0].u_slice.load_reg;
  assign leaf_valid    = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.valid_reg;
  assign head_valid    = u_dut.u_bank.g_bank[0].u_slice.head_valid_reg;
  assign tail_valid    = u_dut.u_bank.g_bank[0].u_slice.tail_valid_reg;
  assign leaf_index    = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.index_reg;
  assign leaf_bitmap   = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.bitmap_reg;
  assign leaf_onehot   = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.onehot_reg;

endmodule
