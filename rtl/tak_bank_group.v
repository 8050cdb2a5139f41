// Pattern group: last stage of the fan-out tree, the group's patterns and its leaf encoder
`include "tak_defs.vh"

module tak_bank_group #(
    parameter WIDTH   = 32,
    parameter INDEX_W = 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush_next,
    input  wire                      selftest_clear,
    // Tree input from the bank stage
    input  wire [   `TAK_LAYERS-1:0] in_hit,
    input  wire                      in_init,
    input  wire                      in_wr,
    input  wire                      in_ctx,
    input  wire [       INDEX_W-1:0] in_addr,
    input  wire [`TAK_PATTERN_W-1:0] in_payload,
    // Readout context and its firing rule
    input  wire                      in_rd_ctx,
    input  wire [               3:0] in_threshold,
    input  wire [   `TAK_LAYERS-1:0] in_required,
    input  wire [   `TAK_LAYERS-1:0] in_active,
    // Leaf encoder
    input  wire                      leaf_load,
    input  wire                      leaf_take,
    output wire                      cand_valid,
    output wire [       INDEX_W-1:0] cand_index,
    output wire [ `TAK_BITMAP_W-1:0] cand_bitmap
);

  // Copy of dp_flush, registered here from its next value. A self-test abort by run clears what
  // a flush clears.
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  wire                           dp_flush = dp_flush_reg || selftest_clear;

  wire [        `TAK_LAYERS-1:0] stage_hit;
  wire                           stage_init;
  wire                           stage_wr;
  wire                           stage_ctx;
  wire [            INDEX_W-1:0] stage_addr;
  wire [     `TAK_PATTERN_W-1:0] stage_payload;
  wire                           stage_rd_ctx;
  wire [                    3:0] stage_threshold;
  wire [        `TAK_LAYERS-1:0] stage_required;
  wire [        `TAK_LAYERS-1:0] stage_active;

  wire [              WIDTH-1:0] avail;
  wire [WIDTH*`TAK_BITMAP_W-1:0] bitmaps;
  wire [              WIDTH-1:0] cand_onehot;

  // Group stage of the tree
  tak_bank_stage #(
      .ADDR_W(INDEX_W)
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

  // Patterns
  genvar p;
  generate
    for (p = 0; p < WIDTH; p = p + 1) begin : g_pattern
      localparam [INDEX_W-1:0] PATTERN_ID = p;
      tak_bank_pattern u_pattern (
          .clk      (clk),
          .rst_n    (rst_n),
          .wr_en    (stage_wr && (stage_addr == PATTERN_ID)),
          .payload  (stage_payload),
          .hit_valid(stage_hit),
          .init     (stage_init),
          .ctx      (stage_ctx),
          .rd_ctx   (stage_rd_ctx),
          .threshold(stage_threshold),
          .required (stage_required),
          .active   (stage_active),
          .kill_set (leaf_take && cand_onehot[p]),
          .avail    (avail[p]),
          .bitmap   (bitmaps[p*`TAK_BITMAP_W+:`TAK_BITMAP_W])
      );
    end
  endgenerate

  // Leaf encoder
  tak_bank_leaf #(
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W)
  ) u_leaf (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (dp_flush),
      .load       (leaf_load),
      .take       (leaf_take),
      .avail      (avail),
      .bitmaps    (bitmaps),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .cand_onehot(cand_onehot)
  );

endmodule
