// One associative-memory pattern with its two match contexts
`include "tak_defs.vh"

module tak_bank_pattern (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wr_en,
    input  wire [`TAK_PATTERN_W-1:0] payload,
    input  wire [   `TAK_LAYERS-1:0] hit_valid,
    input  wire                      init,
    input  wire                      ctx,
    input  wire                      rd_ctx,
    input  wire [               3:0] threshold,
    input  wire [   `TAK_LAYERS-1:0] required,
    input  wire [   `TAK_LAYERS-1:0] active,
    input  wire                      kill_set,
    output wire                      avail,
    output wire [ `TAK_BITMAP_W-1:0] bitmap
);

  localparam LANE_MASK_LSB = `TAK_LAYERS * `TAK_SS_W;

  reg     [`TAK_PATTERN_W-1:0] word_reg;
  reg                          enable_reg;
  reg     [   `TAK_LAYERS-1:0] match0_reg;
  reg     [   `TAK_LAYERS-1:0] match1_reg;
  reg                          kill0_reg;
  reg                          kill1_reg;
  reg                          fired_reg;

  reg     [   `TAK_LAYERS-1:0] lane_match;
  reg     [               3:0] matched_count;
  reg                          fires;

  wire    [   `TAK_LAYERS-1:0] match_sel = rd_ctx ? match1_reg : match0_reg;
  wire    [   `TAK_LAYERS-1:0] matched = match_sel & active;
  wire                         kill_sel = rd_ctx ? kill1_reg : kill0_reg;

  // Ternary compare, one lane per layer
  integer                      l;
  always @* begin
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      lane_match[l] = hit_valid[l] &&
          (((payload[l*`TAK_SS_W+:`TAK_SS_W] ^ word_reg[l*`TAK_LWORD_W+:`TAK_SS_W]) &
            ~{{(`TAK_SS_W - `TAK_DC_W) {1'b0}},
              word_reg[l*`TAK_LWORD_W+`TAK_SS_W+:`TAK_DC_W] &
              payload[LANE_MASK_LSB+l*`TAK_DC_W+:`TAK_DC_W]}) == {`TAK_SS_W{1'b0}});
    end
  end

  // Firing rule on the context being read out
  integer k;
  always @* begin
    matched_count = 4'd0;
    for (k = 0; k < `TAK_LAYERS; k = k + 1) begin
      matched_count = matched_count + {3'd0, matched[k]};
    end
    fires = enable_reg && (matched_count >= threshold) &&
        ((required & ~matched) == {`TAK_LAYERS{1'b0}});
  end

  // Pattern word
  always @(posedge clk) begin
    if (wr_en) begin
      word_reg <= payload;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else if (wr_en) begin
      enable_reg <= |payload;
    end
  end

  // Match and kill flops per context
  always @(posedge clk) begin
    if (init && !ctx) begin
      match0_reg <= {`TAK_LAYERS{1'b0}};
    end else if (!ctx) begin
      match0_reg <= match0_reg | lane_match;
    end
    if (init && ctx) begin
      match1_reg <= {`TAK_LAYERS{1'b0}};
    end else if (ctx) begin
      match1_reg <= match1_reg | lane_match;
    end
  end

  always @(posedge clk) begin
    if (init && !ctx) begin
      kill0_reg <= 1'b0;
    end else if (kill_set && !rd_ctx) begin
      kill0_reg <= 1'b1;
    end
    if (init && ctx) begin
      kill1_reg <= 1'b0;
    end else if (kill_set && rd_ctx) begin
      kill1_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    fired_reg <= fires;
  end

  assign avail  = fired_reg && !kill_sel;
  assign bitmap = matched;

endmodule
