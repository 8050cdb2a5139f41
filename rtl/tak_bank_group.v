// Pattern group: last stage of the fan-out tree, the group's patterns and its leaf encoder
`include "tak_defs.vh"

module tak_bank_group #(
    parameter WIDTH   = 32,
    parameter INDEX_W = 5
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush,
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

  reg  [        `TAK_LAYERS-1:0] hit_reg;
  reg                            init_reg;
  reg                            wr_reg;
  reg                            ctx_reg;
  reg  [            INDEX_W-1:0] addr_reg;
  reg  [     `TAK_PATTERN_W-1:0] payload_reg;
  reg                            rd_ctx_reg;
  reg  [                    3:0] threshold_reg;
  reg  [        `TAK_LAYERS-1:0] required_reg;
  reg  [        `TAK_LAYERS-1:0] active_reg;

  wire [              WIDTH-1:0] avail;
  wire [WIDTH*`TAK_BITMAP_W-1:0] bitmaps;
  wire [              WIDTH-1:0] cand_onehot;

  // Group stage of the tree
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      hit_reg  <= {`TAK_LAYERS{1'b0}};
      init_reg <= 1'b0;
    end else begin
      hit_reg  <= in_hit;
      init_reg <= in_init;
    end
  end

  // A pattern write in flight is kept through a flush, since tables survive it
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_reg <= 1'b0;
    end else begin
      wr_reg <= in_wr;
    end
  end

  always @(posedge clk) begin
    ctx_reg       <= in_ctx;
    addr_reg      <= in_addr;
    payload_reg   <= in_payload;
    rd_ctx_reg    <= in_rd_ctx;
    threshold_reg <= in_threshold;
    required_reg  <= in_required;
    active_reg    <= in_active;
  end

  // Patterns
  genvar p;
  generate
    for (p = 0; p < WIDTH; p = p + 1) begin : g_pattern
      localparam [INDEX_W-1:0] PATTERN_ID = p;
      tak_bank_pattern u_pattern (
          .clk      (clk),
          .rst_n    (rst_n),
          .wr_en    (wr_reg && (addr_reg == PATTERN_ID)),
          .payload  (payload_reg),
          .hit_valid(hit_reg),
          .init     (init_reg),
          .ctx      (ctx_reg),
          .rd_ctx   (rd_ctx_reg),
          .threshold(threshold_reg),
          .required (required_reg),
          .active   (active_reg),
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
