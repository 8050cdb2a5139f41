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

  reg [   `TAK_LAYERS-1:0] hit_reg;
  reg                      init_reg;
  reg                      wr_reg;
  reg                      ctx_reg;
  reg [        ADDR_W-1:0] addr_reg;
  reg [`TAK_PATTERN_W-1:0] payload_reg;
  reg                      rd_ctx_reg;
  reg [               3:0] threshold_reg;
  reg [   `TAK_LAYERS-1:0] required_reg;
  reg [   `TAK_LAYERS-1:0] active_reg;

  // Bank stage of the tree
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      hit_reg  <= {`TAK_LAYERS{1'b0}};
      init_reg <= 1'b0;
    end else begin
      hit_reg  <= in_hit;
      init_reg <= in_init;
    end
  end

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

  // Groups
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire group_wr;
      if (GROUPS > 1) begin : g_decode
        localparam [ADDR_W-INDEX_W-1:0] GROUP_ID = g;
        assign group_wr = wr_reg && (addr_reg[ADDR_W-1:INDEX_W] == GROUP_ID);
      end else begin : g_single
        assign group_wr = wr_reg;
      end

      tak_bank_group #(
          .WIDTH  (GROUP_PATTERNS),
          .INDEX_W(INDEX_W)
      ) u_group (
          .clk         (clk),
          .rst_n       (rst_n),
          .dp_flush    (dp_flush),
          .in_hit      (hit_reg),
          .in_init     (init_reg),
          .in_wr       (group_wr),
          .in_ctx      (ctx_reg),
          .in_addr     (addr_reg[INDEX_W-1:0]),
          .in_payload  (payload_reg),
          .in_rd_ctx   (rd_ctx_reg),
          .in_threshold(threshold_reg),
          .in_required (required_reg),
          .in_active   (active_reg),
          .leaf_load   (leaf_load),
          .leaf_take   (leaf_take[g]),
          .cand_valid  (cand_valid[g]),
          .cand_index  (cand_index[g*INDEX_W+:INDEX_W]),
          .cand_bitmap (cand_bitmap[g*`TAK_BITMAP_W+:`TAK_BITMAP_W])
      );
    end
  endgenerate

endmodule
