// Associative memory with two event contexts.
// Headers, hits, trailers and pattern writes from the SM stream and the load port enter
// one registered fan-out tree (top, bank, group stage), so every pattern sees an event's
// init before its first hit. The end marker follows a copy of the tree with the same
// depth and marks the context done, after which tak_penc reads its fired patterns out
// through the candidate queue of each bank.
`include "tak_defs.vh"

module tak_bank #(
    parameter NUM_BANKS      = 8,
    parameter BANK_PATTERNS  = 512,
    // Derived, never overridden
    parameter GROUP_PATTERNS = (BANK_PATTERNS < 32) ? BANK_PATTERNS : 32,
    parameter ADDR_W         = $clog2(BANK_PATTERNS)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               dp_flush_next,
    input  wire                               selftest_clear,
    output wire                               idle,
    // SM stream
    input  wire                               sm_valid,
    input  wire [            `TAK_KIND_W-1:0] sm_kind,
    input  wire [            `TAK_LAYERS-1:0] sm_lane_valid,
    input  wire [  `TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    // Pattern write port
    input  wire                               pat_wr_en,
    input  wire [            `TAK_ROAD_W-1:0] pat_wr_addr,
    input  wire [         `TAK_PATTERN_W-1:0] pat_wr_data,
    // Context state to tak_penc
    output wire [                        1:0] ctx_done,
    output wire                               fire_valid,
    output wire [          2*`TAK_DESC_W-1:0] ctx_desc,
    output wire [           2*`TAK_TRL_W-1:0] ctx_trl,
    input  wire                               rd_ctx,
    input  wire [                        1:0] ctx_read,
    input  wire [                        1:0] ctx_release,
    // Bank candidates to tak_penc
    output wire [              NUM_BANKS-1:0] cand_valid,
    output wire [       NUM_BANKS*ADDR_W-1:0] cand_index,
    output wire [NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap,
    input  wire                               leaf_load,
    input  wire [              NUM_BANKS-1:0] leaf_take
);

  // Copy of dp_flush, registered here from its next value
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  wire dp_flush = dp_flush_reg;

  localparam BANK_STRIDE_W = 9;
  localparam BANK_SEL_W = `TAK_ROAD_W - BANK_STRIDE_W;
  localparam SL_SS_LSB = 16;
  localparam LANE_MASK_LSB = `TAK_LAYERS * `TAK_SS_W;
  // Cycles from a stable readout context to valid fired flops: top, bank and group
  // copies of the firing rule, then the fired flop itself.
  localparam [1:0] SETTLE_CYCLES = 2'd3;

  // Context records
  reg [`TAK_DESC_W-1:0] desc0_reg;
  reg [`TAK_DESC_W-1:0] desc1_reg;
  reg [`TAK_TRL_W-1:0] trl0_reg;
  reg [`TAK_TRL_W-1:0] trl1_reg;
  reg load_ctx_reg;
  reg [1:0] ctx_busy_reg;
  reg [1:0] ctx_done_reg;

  // Top stage of the tree
  reg [`TAK_LAYERS-1:0] top_hit_reg;
  reg top_init_reg;
  reg top_end_reg;
  reg top_wr_reg;
  reg top_ctx_reg;
  reg [BANK_SEL_W-1:0] top_bank_reg;
  reg [ADDR_W-1:0] top_addr_reg;
  reg [`TAK_PATTERN_W-1:0] top_payload_reg;

  // End marker and occupancy alongside the bank and group stages
  reg bank_end_reg;
  reg bank_end_ctx_reg;
  reg bank_busy_reg;
  reg group_end_reg;
  reg group_end_ctx_reg;
  reg group_busy_reg;

  // Firing rule of the readout context
  reg rd_ctx_reg;
  reg [3:0] rd_threshold_reg;
  reg [`TAK_LAYERS-1:0] rd_required_reg;
  reg [`TAK_LAYERS-1:0] rd_active_reg;
  reg [1:0] settle_reg;

  // A self-test abort by run clears what a flush clears
  wire clear = dp_flush || selftest_clear;

  wire sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire sm_hit = sm_valid && (sm_kind == `TAK_K_DATA);
  wire sm_trl = sm_valid && (sm_kind == `TAK_K_TRL);
  wire hdr_ctx = sm_data[`TAK_D_CTX];
  wire [`TAK_LAYERS*`TAK_DC_W-1:0] load_dcw = load_ctx_reg ? desc1_reg[`TAK_D_DCW] : desc0_reg[`TAK_D_DCW];
  wire [3:0] rd_threshold = rd_ctx ? desc1_reg[`TAK_D_THRESHOLD] : desc0_reg[`TAK_D_THRESHOLD];
  wire [`TAK_LAYERS-1:0] rd_required = rd_ctx ? desc1_reg[`TAK_D_REQUIRED] : desc0_reg[`TAK_D_REQUIRED];
  wire rd_eight = rd_ctx ? desc1_reg[`TAK_D_EIGHT] : desc0_reg[`TAK_D_EIGHT];

  // Writes to the index holes of a small bank are dropped
  wire wr_in_build;
  generate
    if (ADDR_W < BANK_STRIDE_W) begin : g_index_hole
      assign wr_in_build = (pat_wr_addr[BANK_STRIDE_W-1:ADDR_W] == {(BANK_STRIDE_W - ADDR_W) {1'b0}});
    end else begin : g_no_index_hole
      assign wr_in_build = 1'b1;
    end
  endgenerate

  // Hit lanes: superstrips and the don't-care mask of each layer
  reg [`TAK_PATTERN_W-1:0] hit_payload;
  reg [`TAK_DC_W-1:0] width;
  integer l;
  always @* begin
    hit_payload = {`TAK_PATTERN_W{1'b0}};
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      width = load_dcw[l*`TAK_DC_W+:`TAK_DC_W];
      hit_payload[l*`TAK_SS_W+:`TAK_SS_W] = sm_data[l*`TAK_SL_W+SL_SS_LSB+:`TAK_SS_W];
      hit_payload[LANE_MASK_LSB+l*`TAK_DC_W+:`TAK_DC_W] = {width[1], width[1] | width[0]};
    end
  end

  // Context records
  always @(posedge clk) begin
    if (sm_hdr && !hdr_ctx) begin
      desc0_reg <= sm_data[`TAK_DESC_W-1:0];
    end
    if (sm_hdr && hdr_ctx) begin
      desc1_reg <= sm_data[`TAK_DESC_W-1:0];
    end
    if (sm_trl && !load_ctx_reg) begin
      trl0_reg <= sm_data[`TAK_TRL_W-1:0];
    end
    if (sm_trl && load_ctx_reg) begin
      trl1_reg <= sm_data[`TAK_TRL_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      load_ctx_reg <= 1'b0;
      ctx_busy_reg <= 2'b00;
      ctx_done_reg <= 2'b00;
    end else begin
      if (sm_hdr) begin
        load_ctx_reg <= hdr_ctx;
      end
      ctx_busy_reg <= (ctx_busy_reg & ~ctx_release) | ({2{sm_hdr}} & {hdr_ctx, !hdr_ctx});
      ctx_done_reg <= (ctx_done_reg & ~ctx_read) |
          ({2{group_end_reg}} & {group_end_ctx_reg, !group_end_ctx_reg});
    end
  end

  // Top stage
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      top_hit_reg  <= {`TAK_LAYERS{1'b0}};
      top_init_reg <= 1'b0;
      top_end_reg  <= 1'b0;
    end else begin
      top_hit_reg  <= sm_hit ? sm_lane_valid : {`TAK_LAYERS{1'b0}};
      top_init_reg <= sm_hdr;
      top_end_reg  <= sm_trl;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      top_wr_reg <= 1'b0;
    end else begin
      top_wr_reg <= pat_wr_en && wr_in_build;
    end
  end

  always @(posedge clk) begin
    top_ctx_reg     <= sm_hdr ? hdr_ctx : load_ctx_reg;
    top_bank_reg    <= pat_wr_addr[`TAK_ROAD_W-1:BANK_STRIDE_W];
    top_addr_reg    <= pat_wr_addr[ADDR_W-1:0];
    top_payload_reg <= pat_wr_en ? pat_wr_data : hit_payload;
  end

  // End marker copy of the bank and group stages
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      bank_end_reg   <= 1'b0;
      bank_busy_reg  <= 1'b0;
      group_end_reg  <= 1'b0;
      group_busy_reg <= 1'b0;
    end else begin
      bank_end_reg   <= top_end_reg;
      bank_busy_reg  <= top_init_reg || top_end_reg || top_wr_reg || (|top_hit_reg);
      group_end_reg  <= bank_end_reg;
      group_busy_reg <= bank_busy_reg;
    end
  end

  always @(posedge clk) begin
    bank_end_ctx_reg  <= top_ctx_reg;
    group_end_ctx_reg <= bank_end_ctx_reg;
  end

  // Firing rule of the readout context
  always @(posedge clk) begin
    rd_ctx_reg       <= rd_ctx;
    rd_threshold_reg <= (rd_threshold == 4'd0) ? 4'd1 : rd_threshold;
    rd_active_reg    <= rd_eight ? 8'hFF : 8'h3F;
    rd_required_reg  <= rd_required & (rd_eight ? 8'hFF : 8'h3F);
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      settle_reg <= 2'd0;
    end else if ((rd_ctx != rd_ctx_reg) || !ctx_done_reg[rd_ctx]) begin
      settle_reg <= 2'd0;
    end else if (settle_reg != SETTLE_CYCLES) begin
      settle_reg <= settle_reg + 2'd1;
    end
  end

  // Banks
  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_ID = b;
      tak_bank_slice #(
          .BANK_PATTERNS (BANK_PATTERNS),
          .GROUP_PATTERNS(GROUP_PATTERNS)
      ) u_slice (
          .clk           (clk),
          .rst_n         (rst_n),
          .dp_flush_next (dp_flush_next),
          .selftest_clear(selftest_clear),
          .in_hit        (top_hit_reg),
          .in_init       (top_init_reg),
          .in_wr         (top_wr_reg && (top_bank_reg == BANK_ID)),
          .in_ctx        (top_ctx_reg),
          .in_addr       (top_addr_reg),
          .in_payload    (top_payload_reg),
          .in_rd_ctx     (rd_ctx_reg),
          .in_threshold  (rd_threshold_reg),
          .in_required   (rd_required_reg),
          .in_active     (rd_active_reg),
          .leaf_load     (leaf_load),
          .head_take     (leaf_take[b]),
          .head_valid    (cand_valid[b]),
          .head_index    (cand_index[b*ADDR_W+:ADDR_W]),
          .head_bitmap   (cand_bitmap[b*`TAK_BITMAP_W+:`TAK_BITMAP_W])
      );
    end
  endgenerate

  assign ctx_done = ctx_done_reg;
  assign fire_valid = (settle_reg == SETTLE_CYCLES) && ctx_done_reg[rd_ctx] && (rd_ctx == rd_ctx_reg);
  assign ctx_desc = {desc1_reg, desc0_reg};
  assign ctx_trl = {trl1_reg, trl0_reg};

  assign idle = (ctx_busy_reg == 2'b00) && !bank_busy_reg && !group_busy_reg &&
      !top_init_reg && !top_end_reg && !top_wr_reg && (top_hit_reg == {`TAK_LAYERS{1'b0}});

endmodule
