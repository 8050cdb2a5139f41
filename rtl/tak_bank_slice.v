// One bank of patterns: bank stage of the fan-out tree and its groups
`include "tak_defs.vh"

module tak_bank_slice #(
    parameter BANK_PATTERNS  = 512,
    parameter GROUP_PATTERNS = 32,
    // Derived, never overridden
    parameter GROUPS         = BANK_PATTERNS / GROUP_PATTERNS,
    parameter ADDR_W         = $clog2(BANK_PATTERNS),
    parameter INDEX_W        = $clog2(GROUP_PATTERNS)
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            dp_flush,
    // Tree input from the top stage
    input  wire [         `TAK_LAYERS-1:0] in_hit,
    input  wire                            in_init,
    input  wire                            in_wr,
    input  wire                            in_ctx,
    input  wire [              ADDR_W-1:0] in_addr,
    input  wire [      `TAK_PATTERN_W-1:0] in_payload,
    input  wire                            in_rd_ctx,
    input  wire [                     3:0] in_threshold,
    input  wire [         `TAK_LAYERS-1:0] in_required,
    input  wire [         `TAK_LAYERS-1:0] in_active,
    // Leaf encoders, one per group
    input  wire                            leaf_load,
    input  wire [              GROUPS-1:0] leaf_take,
    output wire [              GROUPS-1:0] cand_valid,
    output wire [      GROUPS*INDEX_W-1:0] cand_index,
    output wire [GROUPS*`TAK_BITMAP_W-1:0] cand_bitmap
);

  wire [   `TAK_LAYERS-1:0] stage_hit;
  wire                      stage_init;
  wire                      stage_wr;
  wire                      stage_ctx;
  wire [        ADDR_W-1:0] stage_addr;
  wire [`TAK_PATTERN_W-1:0] stage_payload;
  wire                      stage_rd_ctx;
  wire [               3:0] stage_threshold;
  wire [   `TAK_LAYERS-1:0] stage_required;
  wire [   `TAK_LAYERS-1:0] stage_active;

  // Bank stage of the tree
  tak_bank_stage #(
      .ADDR_W(ADDR_W)
  ) u_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .in_hit       (in_hit),
      .in_init      (in_init),
      .in_wr        (in_wr),
      .in_ctx       (in_ctx),
      .in_addr      (in_addr),
      .in_payload   (in_payload),
      .in_rd_ctx    (in_rd_ctx),
      .in_threshold (in_threshold),
      .in_required  (in_required),
      .in_active    (in_active),
      .out_hit      (stage_hit),
      .out_init     (stage_init),
      .out_wr       (stage_wr),
      .out_ctx      (stage_ctx),
      .out_addr     (stage_addr),
      .out_payload  (stage_payload),
      .out_rd_ctx   (stage_rd_ctx),
      .out_threshold(stage_threshold),
      .out_required (stage_required),
      .out_active   (stage_active)
  );

  // Groups
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire group_wr;
      if (GROUPS > 1) begin : g_decode
        localparam [ADDR_W-INDEX_W-1:0] GROUP_ID = g;
        assign group_wr = stage_wr && (stage_addr[ADDR_W-1:INDEX_W] == GROUP_ID);
      end else begin : g_single
        assign group_wr = stage_wr;
      end

      tak_bank_group #(
          .WIDTH  (GROUP_PATTERNS),
          .INDEX_W(INDEX_W)
      ) u_group (
          .clk         (clk),
          .rst_n       (rst_n),
          .dp_flush    (dp_flush),
          .in_hit      (stage_hit),
          .in_init     (stage_init),
          .in_wr       (group_wr),
          .in_ctx      (stage_ctx),
          .in_addr     (stage_addr[INDEX_W-1:0]),
          .in_payload  (stage_payload),
          .in_rd_ctx   (stage_rd_ctx),
          .in_threshold(stage_threshold),
          .in_required (stage_required),
          .in_active   (stage_active),
          .leaf_load   (leaf_load),
          .leaf_take   (leaf_take[g]),
          .cand_valid  (cand_valid[g]),
          .cand_index  (cand_index[g*INDEX_W+:INDEX_W]),
          .cand_bitmap (cand_bitmap[g*`TAK_BITMAP_W+:`TAK_BITMAP_W])
      );
    end
  endgenerate

endmodule
