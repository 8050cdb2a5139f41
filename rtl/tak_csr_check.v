// Check-pattern sequencer and result FIFO. An accepted start sends a private
// event into the bank tree (header, one hit beat with the check words, trailer)
// in the context the next event would take, and tak_penc returns the fired
// addresses of that context, which we count and keep in a 256-entry FIFO.
`include "tak_defs.vh"

module tak_csr_check (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dp_flush,
    // Start and configuration
    input  wire                             start,
    input  wire [          `TAK_LAYERS-1:0] start_mask,
    input  wire [`TAK_LAYERS*`TAK_SS_W-1:0] words,
    input  wire                             next_ctx,
    // Status
    output wire                             busy,
    output wire                             done,
    output wire [                     12:0] count,
    output wire                             overflow,
    // Check event into the bank tree
    output wire                             tree_valid,
    output wire [          `TAK_KIND_W-1:0] tree_kind,
    output wire [          `TAK_LAYERS-1:0] tree_lane_valid,
    output wire [`TAK_LAYERS*`TAK_SL_W-1:0] tree_data,
    // Fired addresses from tak_penc
    input  wire                             road_valid,
    input  wire [          `TAK_ROAD_W-1:0] road,
    input  wire                             road_done,
    // Result FIFO read side
    input  wire                             result_pop,
    output wire                             result_valid,
    output wire [          `TAK_ROAD_W-1:0] result_road
);

  localparam LAYERS = `TAK_LAYERS;
  localparam DATA_W = `TAK_LAYERS * `TAK_SL_W;
  localparam RESULTS = 256;
  localparam FIFO_COUNT_W = 9;
  localparam COUNT_W = 13;
  localparam SL_SS_LSB = 16;
  // The last address comes with road_done at the latest, and it can be read two cycles later
  localparam DONE_DELAY = 2;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_HIT = 2'd1;
  localparam [1:0] S_TRAILER = 2'd2;
  localparam [1:0] S_WAIT = 2'd3;

  reg [1:0] state_reg;
  reg busy_reg;
  reg done_reg;
  reg [DONE_DELAY-1:0] done_delay_reg;
  reg [LAYERS-1:0] mask_reg;
  reg [COUNT_W-1:0] count_reg;

  reg out_valid_reg;
  reg [`TAK_KIND_W-1:0] out_kind_reg;
  reg [LAYERS-1:0] out_lane_valid_reg;
  reg [DATA_W-1:0] out_data_reg;

  // Descriptor of the check event
  reg [3:0] mask_count;
  integer l;
  always @(*) begin
    mask_count = 4'd0;
    for (l = 0; l < LAYERS; l = l + 1) begin
      mask_count = mask_count + {3'd0, start_mask[l]};
    end
  end

  wire [`TAK_DESC_W-1:0] descriptor;
  assign descriptor[`TAK_D_TAG]                     = {`TAK_TAG_W{1'b0}};
  assign descriptor[`TAK_D_GEN]                     = {`TAK_GEN_W{1'b0}};
  assign descriptor[`TAK_D_CTX]                     = next_ctx;
  assign descriptor[`TAK_D_EIGHT]                   = 1'b1;
  assign descriptor[`TAK_D_THRESHOLD]               = mask_count;
  assign descriptor[`TAK_D_REQUIRED]                = start_mask;
  assign descriptor[`TAK_D_DCW]                     = {(LAYERS * `TAK_DC_W) {1'b0}};
  assign descriptor[`TAK_D_BITMAP_EN]               = 1'b0;
  assign descriptor[`TAK_D_RECOVERY_EN]             = 1'b0;
  assign descriptor[`TAK_D_MON_EN]                  = 1'b0;
  assign descriptor[`TAK_D_CAP]                     = 8'd0;
  assign descriptor[`TAK_D_SHARE]                   = 4'd0;
  assign descriptor[`TAK_D_CHECK]                   = 1'b1;
  assign descriptor[`TAK_D_SELFTEST]                = 1'b0;
  assign descriptor[`TAK_D_CHAIN_ID]                = 4'd0;
  assign descriptor[`TAK_D_CHAIN_UP]                = 1'b0;
  assign descriptor[`TAK_D_CHAIN_DOWN]              = 1'b0;
  assign descriptor[`TAK_DESC_W-1:`TAK_D_SPARE_LSB] = {(`TAK_DESC_W - `TAK_D_SPARE_LSB) {1'b0}};

  // Hit beat, one superstrip per masked layer
  reg [DATA_W-1:0] hit_data;
  always @(*) begin
    hit_data = {DATA_W{1'b0}};
    for (l = 0; l < LAYERS; l = l + 1) begin
      hit_data[l*`TAK_SL_W+SL_SS_LSB+:`TAK_SS_W] = words[l*`TAK_SS_W+:`TAK_SS_W];
    end
  end

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      state_reg      <= S_IDLE;
      busy_reg       <= 1'b0;
      done_delay_reg <= {DONE_DELAY{1'b0}};
    end else begin
      done_delay_reg <= {done_delay_reg[DONE_DELAY-2:0], road_done && (state_reg == S_WAIT)};
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg <= S_HIT;
            busy_reg  <= 1'b1;
          end
        end
        S_HIT:     state_reg <= S_TRAILER;
        S_TRAILER: state_reg <= S_WAIT;
        default: begin
          if (done_delay_reg[DONE_DELAY-1]) begin
            state_reg <= S_IDLE;
            busy_reg  <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      mask_reg <= {LAYERS{1'b0}};
    end else begin
      if (start && (state_reg == S_IDLE)) begin
        done_reg <= 1'b0;
        mask_reg <= start_mask;
      end else if (done_delay_reg[DONE_DELAY-1] && (state_reg == S_WAIT) && !dp_flush) begin
        done_reg <= 1'b1;
      end
    end
  end

  // Tree outputs, registered
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      out_valid_reg      <= 1'b0;
      out_kind_reg       <= `TAK_K_DATA;
      out_lane_valid_reg <= {LAYERS{1'b0}};
    end else begin
      out_valid_reg      <= (start && (state_reg == S_IDLE)) || (state_reg == S_HIT) ||
          (state_reg == S_TRAILER);
      out_lane_valid_reg <= (state_reg == S_HIT) ? mask_reg : {LAYERS{1'b0}};
      if (state_reg == S_HIT) begin
        out_kind_reg <= `TAK_K_DATA;
      end else if (state_reg == S_TRAILER) begin
        out_kind_reg <= `TAK_K_TRL;
      end else begin
        out_kind_reg <= `TAK_K_HDR;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_IDLE) begin
      out_data_reg <= {{(DATA_W - `TAK_DESC_W) {1'b0}}, descriptor};
    end else if (state_reg == S_HIT) begin
      out_data_reg <= hit_data;
    end else begin
      out_data_reg <= {DATA_W{1'b0}};
    end
  end

  // Address stage, so the penc outputs only drive flops
  reg in_valid_reg;
  reg [`TAK_ROAD_W-1:0] in_road_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= road_valid && busy_reg;
    end
    in_road_reg <= road;
  end

  // Result FIFO. An address that finds it full is counted only, and a pop in the same cycle
  // does not make room for it. From then on every later address of the check is counted only as
  // well, even once reads have made room, so the FIFO always holds a prefix of the result.
  reg overflow_reg;
  reg dropping_reg;

  wire fifo_clear = start && (state_reg == S_IDLE);
  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire full = (fifo_count == RESULTS[FIFO_COUNT_W-1:0]);
  wire write = in_valid_reg && busy_reg && !full && !dropping_reg;
  // Full comes from the count, and the ready is left to the checker
  wire unused_fifo_ready;
  wire pop = result_pop && result_valid;

  always @(posedge clk) begin
    if (!rst_n || fifo_clear) begin
      count_reg    <= {COUNT_W{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      if (in_valid_reg && busy_reg) begin
        count_reg <= count_reg + 1'b1;
      end
      overflow_reg <= in_valid_reg && busy_reg && full;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fifo_clear || dp_flush) begin
      dropping_reg <= 1'b0;
    end else if (in_valid_reg && busy_reg && full) begin
      dropping_reg <= 1'b1;
    end
  end

  tak_fifo #(
      .WIDTH  (`TAK_ROAD_W),
      .DEPTH  (RESULTS),
      .COUNT_W(FIFO_COUNT_W)
  ) u_results (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (fifo_clear),
      .s_valid(write),
      .s_ready(unused_fifo_ready),
      .s_data (in_road_reg),
      .m_valid(result_valid),
      .m_ready(pop),
      .m_data (result_road),
      .count  (fifo_count)
  );

  assign busy            = busy_reg;
  assign done            = done_reg;
  assign count           = count_reg;
  assign overflow        = overflow_reg;
  assign tree_valid      = out_valid_reg;
  assign tree_kind       = out_kind_reg;
  assign tree_lane_valid = out_lane_valid_reg;
  assign tree_data       = out_data_reg;

endmodule
