// Road readout of the pattern bank, one context at a time in event order.
// Once a context's end marker has passed the tree we send its header, load every
// leaf encoder, give the banks two cycles to fill their candidate queues, then take the
// lowest bank's head each cycle and finish with the trailer carrying the road count.
// The context is released when its trailer has been accepted downstream. A
// check-pattern context sends its roads to the csr instead, and we release it
// without moving on to the other context, because the ingress never counted it.
// Self-test checks use both contexts in turn, so flip_reg toggles the context read
// on top of the event pointer after each of them.
`include "tak_defs.vh"

module tak_penc #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512,
    // Derived, never overridden
    parameter ADDR_W        = $clog2(BANK_PATTERNS)
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               dp_flush_next,
    output wire                               idle,
    // Self-test run and its abort by run
    input  wire                               selftest_busy,
    input  wire                               selftest_clear,
    // Context state from the bank
    input  wire [                        1:0] ctx_done,
    input  wire                               fire_valid,
    input  wire [          2*`TAK_DESC_W-1:0] ctx_desc,
    input  wire [           2*`TAK_TRL_W-1:0] ctx_trl,
    output wire                               rd_ctx,
    output wire [                        1:0] ctx_read,
    // Bank candidates
    input  wire [              NUM_BANKS-1:0] cand_valid,
    input  wire [       NUM_BANKS*ADDR_W-1:0] cand_index,
    input  wire [NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap,
    output wire                               leaf_load,
    output wire [              NUM_BANKS-1:0] leaf_take,
    // PE stream
    output wire                               pe_valid,
    input  wire                               pe_ready,
    output wire [            `TAK_KIND_W-1:0] pe_kind,
    output wire [       `TAK_ROAD_ITEM_W-1:0] pe_data,
    output wire [                        1:0] ctx_release,
    // Check-pattern roads to the csr
    output wire                               chk_valid,
    output wire [            `TAK_ROAD_W-1:0] chk_road,
    output wire                               chk_done,
    output wire [                        1:0] chk_release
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
  localparam COUNT_W = 13;
  localparam ITEM_W = 1 + `TAK_KIND_W + `TAK_ROAD_ITEM_W;

  localparam [1:0] S_WAIT = 2'd0;
  localparam [1:0] S_PREP = 2'd1;
  localparam [1:0] S_ROADS = 2'd2;
  localparam [1:0] S_FILL = 2'd3;

  // Cycles after the load before every bank with a road shows a head: the load register of the
  // bank, then the leaf encoders
  localparam [1:0] FILL_CYCLES = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [1:0] fill_reg;
  reg rd_ctx_reg;
  reg flip_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [1:0] release_reg;
  reg chk_valid_reg;
  reg [`TAK_ROAD_W-1:0] chk_road_reg;
  reg [1:0] chk_release_reg;

  wire fifo_ready;
  wire fifo_valid;
  wire [1:0] fifo_count;
  wire [ITEM_W-1:0] fifo_out;
  reg push;
  reg [ITEM_W-1:0] push_item;
  reg take;
  reg send_trailer;

  // Lowest bank with a candidate. After the fill cycles a bank's head is empty only once the
  // bank has no road left, so no lower road can still be on its way.
  wire [NUM_BANKS-1:0] bank_pick = cand_valid & (~cand_valid + {{(NUM_BANKS - 1) {1'b0}}, 1'b1});
  wire any_valid = |cand_valid;
  reg [`TAK_ROAD_W-1:0] sel_road;
  reg [`TAK_BITMAP_W-1:0] sel_bitmap;

  integer k;
  always @* begin
    sel_road   = {`TAK_ROAD_W{1'b0}};
    sel_bitmap = {`TAK_BITMAP_W{1'b0}};
    for (k = 0; k < NUM_BANKS; k = k + 1) begin
      if (bank_pick[k]) begin
        sel_road = sel_road | {k[BANK_SEL_W-1:0], {BANK_STRIDE_W{1'b0}}} |
            {{(`TAK_ROAD_W - ADDR_W) {1'b0}}, cand_index[k*ADDR_W+:ADDR_W]};
        sel_bitmap = sel_bitmap | cand_bitmap[k*`TAK_BITMAP_W+:`TAK_BITMAP_W];
      end
    end
  end

  assign leaf_take = {NUM_BANKS{take}} & bank_pick;

  // Sequencer
  wire read_ctx = rd_ctx_reg ^ flip_reg;
  wire [  `TAK_DESC_W-1:0] desc = read_ctx ? ctx_desc[`TAK_DESC_W+:`TAK_DESC_W] :
      ctx_desc[0+:`TAK_DESC_W];
  // The descriptor of the context being read stays put until its release
  wire check_event = desc[`TAK_D_CHECK];
  wire [`TAK_TRL_W-1:0] trl = read_ctx ? ctx_trl[`TAK_TRL_W+:`TAK_TRL_W] : ctx_trl[0+:`TAK_TRL_W];
  reg [`TAK_TRL_W-1:0] trl_out;

  always @* begin
    trl_out = trl;
    trl_out[`TAK_T_ROADS_FIRED] = count_reg;
  end

  always @* begin
    state_next   = state_reg;
    push         = 1'b0;
    take         = 1'b0;
    send_trailer = 1'b0;
    push_item    = {ITEM_W{1'b0}};
    case (state_reg)
      S_WAIT: begin
        if (ctx_done[read_ctx] && desc[`TAK_D_CHECK]) begin
          state_next = S_PREP;
        end else if (ctx_done[read_ctx] && fifo_ready) begin
          push       = 1'b1;
          push_item  = {read_ctx, `TAK_K_HDR, {(`TAK_ROAD_ITEM_W - `TAK_DESC_W) {1'b0}}, desc};
          state_next = S_PREP;
        end
      end
      S_PREP: begin
        if (fire_valid) begin
          state_next = S_FILL;
        end
      end
      S_FILL: begin
        if (fill_reg == FILL_CYCLES - 2'd1) begin
          state_next = S_ROADS;
        end
      end
      S_ROADS: begin
        if (any_valid) begin
          if (check_event) begin
            take = 1'b1;
          end else if (fifo_ready) begin
            push = 1'b1;
            take = 1'b1;
            push_item = {
              read_ctx,
              `TAK_K_DATA,
              {(`TAK_ROAD_ITEM_W - `TAK_BITMAP_W - `TAK_ROAD_W) {1'b0}},
              sel_bitmap,
              sel_road
            };
          end
        end else if (check_event) begin
          send_trailer = 1'b1;
          state_next   = S_WAIT;
        end else if (fifo_ready) begin
          push = 1'b1;
          send_trailer = 1'b1;
          push_item = {read_ctx, `TAK_K_TRL, {(`TAK_ROAD_ITEM_W - `TAK_TRL_W) {1'b0}}, trl_out};
          state_next = S_WAIT;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush || selftest_clear) begin
      state_reg <= S_WAIT;
      fill_reg  <= 2'd0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      state_reg <= state_next;
      fill_reg  <= (state_reg == S_FILL) ? fill_reg + 2'd1 : 2'd0;
      if (send_trailer) begin
        count_reg <= {COUNT_W{1'b0}};
      end else if (take) begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  // Event pointer. An abort by run leaves it where the ingress expects it.
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      rd_ctx_reg <= 1'b0;
    end else if (send_trailer && !check_event) begin
      rd_ctx_reg <= !rd_ctx_reg;
    end
  end

  // Self-test context flip, 0 whenever the self-test is idle
  always @(posedge clk) begin
    if (!rst_n || dp_flush || selftest_clear || !selftest_busy) begin
      flip_reg <= 1'b0;
    end else if (send_trailer && check_event && desc[`TAK_D_SELFTEST]) begin
      flip_reg <= !flip_reg;
    end
  end

  // Output queue
  tak_fifo #(
      .WIDTH  (ITEM_W),
      .DEPTH  (3),
      .COUNT_W(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data (push_item),
      .m_valid(fifo_valid),
      .m_ready(pe_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  // Release a context the cycle after its trailer is accepted
  wire trl_accept = fifo_valid && pe_ready && (fifo_out[`TAK_ROAD_ITEM_W+:`TAK_KIND_W] == `TAK_K_TRL);

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      release_reg <= 2'b00;
    end else begin
      release_reg <= {trl_accept && fifo_out[ITEM_W-1], trl_accept && !fifo_out[ITEM_W-1]};
    end
  end

  // Check-pattern outputs, registered
  always @(posedge clk) begin
    if (!rst_n || dp_flush || selftest_clear) begin
      chk_valid_reg   <= 1'b0;
      chk_release_reg <= 2'b00;
    end else begin
      chk_valid_reg   <= take && check_event;
      chk_release_reg <= {2{send_trailer && check_event}} & {read_ctx, !read_ctx};
    end
  end

  always @(posedge clk) begin
    chk_road_reg <= sel_road;
  end

  assign chk_valid = chk_valid_reg;
  assign chk_road = chk_road_reg;
  assign chk_done = |chk_release_reg;
  assign chk_release = chk_release_reg;

  assign pe_valid = fifo_valid;
  assign pe_kind = fifo_out[`TAK_ROAD_ITEM_W+:`TAK_KIND_W];
  assign pe_data = fifo_out[`TAK_ROAD_ITEM_W-1:0];
  assign ctx_release = release_reg;
  assign rd_ctx = read_ctx;
  assign ctx_read = {send_trailer && read_ctx, send_trailer && !read_ctx};
  assign leaf_load = (state_reg == S_PREP) && fire_valid;
  assign idle        = (state_reg == S_WAIT) && (fifo_count == 2'd0) && (release_reg == 2'b00) &&
      !chk_valid_reg && (chk_release_reg == 2'b00);

endmodule
