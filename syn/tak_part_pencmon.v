// Road readout and monitor formatter for layout, side by side as in tak_top
`include "tak_defs.vh"

module tak_part_pencmon #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512,
    parameter ADDR_W        = $clog2(BANK_PATTERNS)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               dp_flush_next,
    output wire                               penc_idle,
    output wire                               mon_idle,
    // Self-test run and its abort by run
    input  wire                               selftest_busy,
    input  wire                               selftest_clear,
    // Bank contexts
    input  wire [                        1:0] ctx_done,
    input  wire                               fire_valid,
    input  wire [          2*`TAK_DESC_W-1:0] ctx_desc,
    input  wire [           2*`TAK_TRL_W-1:0] ctx_trl,
    output wire                               rd_ctx,
    output wire [                        1:0] ctx_read,
    // Candidate queues
    input  wire [              NUM_BANKS-1:0] cand_valid,
    input  wire [       NUM_BANKS*ADDR_W-1:0] cand_index,
    input  wire [NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap,
    output wire                               leaf_load,
    output wire [              NUM_BANKS-1:0] leaf_take,
    // Roads to rw
    output wire                               pe_valid,
    input  wire                               pe_ready,
    output wire [            `TAK_KIND_W-1:0] pe_kind,
    output wire [       `TAK_ROAD_ITEM_W-1:0] pe_data,
    output wire [                        1:0] ctx_release,
    // Check-pattern roads
    output wire                               check_road_valid,
    output wire [            `TAK_ROAD_W-1:0] check_road,
    output wire                               check_road_done,
    output wire [                        1:0] check_release,
    // Roads from rw
    input  wire                               rm_valid,
    output wire                               rm_ready,
    input  wire [            `TAK_KIND_W-1:0] rm_kind,
    input  wire [       `TAK_ROAD_ITEM_W-1:0] rm_data,
    // Local monitor words to the merge
    output wire                               local_valid,
    input  wire                               local_ready,
    output wire [                       31:0] local_data,
    output wire                               local_up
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

endmodule
