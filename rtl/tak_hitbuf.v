// Double-buffered hit store of the eight layers, linked by superstrip bucket.
// Every stored hit of the SM stream is written at its hit index into the page of
// the event's context and inserted at the head of its bucket chain, with a fixed
// latency of three cycles from the SM beat to the hit being readable.
`include "tak_defs.vh"


module tak_hitbuf (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   dp_flush_next,
    // SM stream
    input  wire                                   sm_valid,
    input  wire [                `TAK_KIND_W-1:0] sm_kind,
    input  wire [                `TAK_LAYERS-1:0] sm_lane_valid,
    input  wire [      `TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    // bucket head reads
    input  wire [                `TAK_LAYERS-1:0] hb_head_rd_en,
    input  wire [                `TAK_LAYERS-1:0] hb_head_rd_page,
    input  wire [  `TAK_LAYERS*`TAK_BUCKET_W-1:0] hb_head_rd_bucket,
    output wire [ `TAK_LAYERS*`TAK_HB_HEAD_W-1:0] hb_head_rd_data,
    // hit reads, copy a at 2l and copy b at 2l+1
    input  wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_en,
    input  wire [              `TAK_LAYERS*2-1:0] hb_hit_rd_page,
    input  wire [  `TAK_LAYERS*2*`TAK_HIDX_W-1:0] hb_hit_rd_addr,
    output wire [`TAK_LAYERS*2*`TAK_HB_HIT_W-1:0] hb_hit_rd_data,
    input  wire [                            1:0] page_release,
    output wire                                   idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam HIT_W = `TAK_HB_HIT_W;
  localparam COUNT_W = `TAK_HIDX_W + 1;

  // Flush copy, taken from the next-state value of the control register so that the broadcast
  // has a whole cycle to reach this unit. Each layer registers its own copy, as it is a
  // partition of its own.
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Event state
  reg                             page_reg;
  reg  [             `TAK_M1_DCW] dcw_reg;
  reg  [                     1:0] page_busy_reg;

  // Insertion stage 0
  reg  [              LAYERS-1:0] s0_valid_reg;
  reg                             s0_page_reg;
  reg  [LAYERS*`TAK_BUCKET_W-1:0] s0_bucket_reg;
  reg  [  LAYERS*`TAK_HIDX_W-1:0] s0_addr_reg;
  reg  [    LAYERS*`TAK_SL_W-1:0] s0_data_reg;
  reg  [             COUNT_W-1:0] count_reg                                           [0:LAYERS-1];

  wire                            sm_data_beat = sm_valid && (sm_kind == `TAK_K_DATA);
  wire                            sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire                            sm_ctx = sm_data[`TAK_D_CTX];
  wire [                     1:0] hdr_page = {sm_hdr && sm_ctx, sm_hdr && !sm_ctx};

  // Header: page and widths of the new event
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      page_reg <= 1'b0;
      dcw_reg  <= {16{1'b0}};
    end else if (sm_hdr) begin
      page_reg <= sm_ctx;
      dcw_reg  <= sm_data[`TAK_D_DCW];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      page_busy_reg <= 2'b00;
    end else begin
      page_busy_reg <= (page_busy_reg & ~page_release) | hdr_page;
    end
  end

  // Bucket and hit index of each lane
  genvar l;
  generate
    for (l = 0; l < LAYERS; l = l + 1) begin : g_lane
      wire [`TAK_BUCKET_W+1:0] ss = sm_data[`TAK_SL_W*l+16+:`TAK_BUCKET_W+2];
      wire [1:0] width = dcw_reg[2*l+:2];
      reg [`TAK_BUCKET_W-1:0] bucket;
      always @(*) begin
        case (width)
          2'd0: bucket = ss[`TAK_BUCKET_W-1:0];
          2'd1: bucket = ss[`TAK_BUCKET_W:1];
          default: bucket = ss[`TAK_BUCKET_W+1:2];
        endcase
      end

      // The ingress caps a layer at 256 stored hits, so the count never wraps.
      wire store = sm_data_beat && sm_lane_valid[l];
      always @(posedge clk) begin
        if (!rst_n || dp_flush_reg) begin
          count_reg[l] <= {COUNT_W{1'b0}};
        end else if (sm_hdr) begin
          count_reg[l] <= {COUNT_W{1'b0}};
        end else if (store) begin
          count_reg[l] <= count_reg[l] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || dp_flush_reg) begin
          s0_valid_reg[l] <= 1'b0;
        end else begin
          s0_valid_reg[l] <= store && !count_reg[l][COUNT_W-1];
        end
      end

      always @(posedge clk) begin
        s0_bucket_reg[`TAK_BUCKET_W*l+:`TAK_BUCKET_W] <= bucket;
        s0_addr_reg[`TAK_HIDX_W*l+:`TAK_HIDX_W]       <= count_reg[l][`TAK_HIDX_W-1:0];
        s0_data_reg[`TAK_SL_W*l+:`TAK_SL_W]           <= sm_data[`TAK_SL_W*l+:`TAK_SL_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    s0_page_reg <= page_reg;
  end

  // Layers
  wire [LAYERS-1:0] layer_busy;

  generate
    for (l = 0; l < LAYERS; l = l + 1) begin : g_layer
      tak_hitbuf_layer u_layer (
          .clk           (clk),
          .rst_n         (rst_n),
          .clear_next    (dp_flush_next),
          .wr_valid      (s0_valid_reg[l]),
          .wr_page       (s0_page_reg),
          .wr_bucket     (s0_bucket_reg[`TAK_BUCKET_W*l+:`TAK_BUCKET_W]),
          .wr_addr       (s0_addr_reg[`TAK_HIDX_W*l+:`TAK_HIDX_W]),
          .wr_ss         (s0_data_reg[`TAK_SL_W*l+16+:`TAK_SS_W]),
          .wr_coord      (s0_data_reg[`TAK_SL_W*l+:`TAK_COORD_W]),
          .page_release_0(page_release[0]),
          .page_release_1(page_release[1]),
          .head_rd_en    (hb_head_rd_en[l]),
          .head_rd_page  (hb_head_rd_page[l]),
          .head_rd_bucket(hb_head_rd_bucket[`TAK_BUCKET_W*l+:`TAK_BUCKET_W]),
          .head_rd_data  (hb_head_rd_data[`TAK_HB_HEAD_W*l+:`TAK_HB_HEAD_W]),
          .hit_rd_en_a   (hb_hit_rd_en[2*l]),
          .hit_rd_page_a (hb_hit_rd_page[2*l]),
          .hit_rd_addr_a (hb_hit_rd_addr[`TAK_HIDX_W*2*l+:`TAK_HIDX_W]),
          .hit_rd_data_a (hb_hit_rd_data[HIT_W*2*l+:HIT_W]),
          .hit_rd_en_b   (hb_hit_rd_en[2*l+1]),
          .hit_rd_page_b (hb_hit_rd_page[2*l+1]),
          .hit_rd_addr_b (hb_hit_rd_addr[`TAK_HIDX_W*(2*l+1)+:`TAK_HIDX_W]),
          .hit_rd_data_b (hb_hit_rd_data[HIT_W*(2*l+1)+:HIT_W]),
          .busy          (layer_busy[l])
      );
    end
  endgenerate

  assign idle = (page_busy_reg == 2'b00) && !(|s0_valid_reg) && !(|layer_busy);

endmodule
