// One bank and its penc, wired as in tak_top, for the formal harnesses and the mutant miters
`include "tak_defs.vh"

module tak_bank_penc_fv #(
    parameter BANK_PATTERNS = 16
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dp_flush_next,
    input  wire                             selftest_busy,
    input  wire                             selftest_clear,
    output wire                             bank_idle,
    output wire                             penc_idle,
    // SM stream
    input  wire                             sm_valid,
    input  wire [          `TAK_KIND_W-1:0] sm_kind,
    input  wire [          `TAK_LAYERS-1:0] sm_lane_valid,
    input  wire [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    // Pattern write port
    input  wire                             pat_wr_en,
    input  wire [          `TAK_ROAD_W-1:0] pat_wr_addr,
    input  wire [       `TAK_PATTERN_W-1:0] pat_wr_data,
    // Readout context
    output wire [                      1:0] ctx_done,
    output wire                             rd_ctx,
    output wire [                      1:0] ctx_read,
    // PE stream
    output wire                             pe_valid,
    input  wire                             pe_ready,
    output wire [          `TAK_KIND_W-1:0] pe_kind,
    output wire [     `TAK_ROAD_ITEM_W-1:0] pe_data,
    output wire [                      1:0] ctx_release,
    // Check-pattern roads
    output wire                             chk_valid,
    output wire [          `TAK_ROAD_W-1:0] chk_road,
    output wire                             chk_done,
    output wire [                      1:0] chk_release
);

  localparam NUM_BANKS = 1;
  localparam ADDR_W = $clog2(BANK_PATTERNS);

  wire                     fire_valid;
  wire [2*`TAK_DESC_W-1:0] ctx_desc;
  wire [ 2*`TAK_TRL_W-1:0] ctx_trl;
  wire                     cand_valid;
  wire [       ADDR_W-1:0] cand_index;
  wire [`TAK_BITMAP_W-1:0] cand_bitmap;
  wire                     leaf_load;
  wire                     leaf_take;

  tak_bank #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_clear(selftest_clear),
      .idle          (bank_idle),
      .sm_valid      (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .ctx_done     (ctx_done),
      .fire_valid   (fire_valid),
      .ctx_desc     (ctx_desc),
      .ctx_trl      (ctx_trl),
      .rd_ctx       (rd_ctx),
      .ctx_read     (ctx_read),
      .ctx_release  (ctx_release | chk_release),
      .cand_valid   (cand_valid),
      .cand_index   (cand_index),
      .cand_bitmap  (cand_bitmap),
      .leaf_load    (leaf_load),
      .leaf_take    (leaf_take)
  );

  tak_penc #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_penc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_busy (selftest_busy),
      .selftest_clear(selftest_clear),
      .idle          (penc_idle),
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


`ifdef FORMAL
  // Every copy of the flush loads the same input a step after the start, which the induction
  // must be told
  reg copies_loaded_reg = 1'b0;
  always @(posedge clk) copies_loaded_reg <= 1'b1;

  always @* begin
    if (copies_loaded_reg) begin
      copy_penc : assert (u_penc.dp_flush_reg == u_bank.dp_flush_reg);
      copy_slice : assert (u_bank.g_bank[0].u_slice.dp_flush_reg == u_bank.dp_flush_reg);
`ifndef ABSTRACT_GROUPS
      copy_group :
      assert (u_bank.g_bank[0].u_slice.g_group[0].u_group.dp_flush_reg == u_bank.dp_flush_reg);
`endif
    end
  end
`endif

endmodule
