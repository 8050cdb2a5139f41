// Hit fetch engine of one layer. Road requests queue up, the bucket head of the
// next road is read while the current road's chain is walked, and the walk reads
// two hits per cycle from the two copies of the hit store, following their
// next-but-one pointers. Hits that match the road's ternary word are kept in
// chain order, up to eight, and the walk stops early at the ninth match.
`include "tak_defs.vh"

module tak_comb_fetch (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear_next,
    // road requests
    input  wire                         req_valid,
    output wire                         req_ready,
    input  wire                         req_fire,
    input  wire                         req_page,
    input  wire [    `TAK_BUCKET_W-1:0] req_bucket,
    input  wire [        `TAK_SS_W-1:0] req_ss,
    input  wire [        `TAK_DC_W-1:0] req_mask,
    // hitbuf reads
    output wire                         head_rd_en,
    output wire                         head_rd_page,
    output wire [    `TAK_BUCKET_W-1:0] head_rd_bucket,
    input  wire [   `TAK_HB_HEAD_W-1:0] head_rd_data,
    output wire                         hit_rd_en_a,
    output wire                         hit_rd_page_a,
    output wire [      `TAK_HIDX_W-1:0] hit_rd_addr_a,
    input  wire [    `TAK_HB_HIT_W-1:0] hit_rd_data_a,
    output wire                         hit_rd_en_b,
    output wire                         hit_rd_page_b,
    output wire [      `TAK_HIDX_W-1:0] hit_rd_addr_b,
    input  wire [    `TAK_HB_HIT_W-1:0] hit_rd_data_b,
    // per-road results
    output wire                         res_valid,
    input  wire                         res_ready,
    output wire [                  3:0] res_count,
    output wire                         res_over,
    output wire [`TAK_FETCH_HITS_W-1:0] res_hits,
    output wire                         idle
);

  localparam REQ_W = 1 + 1 + `TAK_BUCKET_W + `TAK_SS_W + `TAK_DC_W;
  localparam KEEP = `TAK_ROAD_HITS_LAYER;
  localparam ENTRY_W = `TAK_HIDX_W + `TAK_COORD_W;
  localparam RES_W = KEEP * ENTRY_W + 4 + 1;
  localparam RES_DEPTH = 2;
  localparam QUEUE_DEPTH = 5;
  localparam COUNT_W = 4;
  localparam STOP_COUNT = KEEP + 1;

  // Request fields
  localparam Q_MASK_LSB = 0;
  localparam Q_SS_LSB = Q_MASK_LSB + `TAK_DC_W;
  localparam Q_BUCKET_LSB = Q_SS_LSB + `TAK_SS_W;
  localparam Q_PAGE = Q_BUCKET_LSB + `TAK_BUCKET_W;
  localparam Q_FIRE = Q_PAGE + 1;

  // Hit store word fields
  localparam W_COORD_LSB = 0;
  localparam W_SS_LSB = 16;
  localparam W_NEXT_LSB = 32;
  localparam W_NEXT_V = 40;

  // Registered clear
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= clear_next;
    end
  end

  // Request queue
  wire             queue_valid;
  wire             queue_pop;
  wire [REQ_W-1:0] queue_data;
  wire [      2:0] queue_count;

  tak_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(3)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_reg),
      .s_valid(req_valid),
      .s_ready(req_ready),
      .s_data ({req_fire, req_page, req_bucket, req_ss, req_mask}),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .count  (queue_count)
  );

  // Head stage: the head word is on head_rd_data while the road waits here
  reg head_valid_reg;
  reg [REQ_W-1:0] head_req_reg;

  // Walker state
  reg walk_active_reg;
  reg walk_pend_a_reg;
  reg walk_pend_b_reg;
  reg [`TAK_HIDX_W-1:0] walk_addr_a_reg;
  reg [`TAK_HIDX_W-1:0] walk_addr_b_reg;
  reg walk_page_reg;
  reg [`TAK_SS_W-1:0] walk_ss_reg;
  reg [`TAK_DC_W-1:0] walk_mask_reg;
  reg [COUNT_W-1:0] walk_count_reg;
  reg [ENTRY_W-1:0] walk_hits_reg[0:KEEP-1];

  // Result queue. Room is reserved when a road is taken, so the push never
  // meets a full queue and its ready is only checked by an assertion.
  wire res_push;
  wire [1:0] res_fill;
  /* verilator lint_off UNUSEDSIGNAL */
  wire res_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_W-1:0] res_in_data;
  wire [RES_W-1:0] res_out_data;

  // Ternary compare on the full superstrip
  wire [`TAK_SS_W-1:0] care = ~{{(`TAK_SS_W - `TAK_DC_W) {1'b0}}, walk_mask_reg};
  wire [`TAK_SS_W-1:0] ss_a = hit_rd_data_a[W_SS_LSB+:`TAK_SS_W];
  wire [`TAK_SS_W-1:0] ss_b = hit_rd_data_b[W_SS_LSB+:`TAK_SS_W];
  wire match_a = walk_pend_a_reg && (((ss_a ^ walk_ss_reg) & care) == {`TAK_SS_W{1'b0}});
  wire match_b = walk_pend_b_reg && (((ss_b ^ walk_ss_reg) & care) == {`TAK_SS_W{1'b0}});

  wire next_a = walk_pend_a_reg && hit_rd_data_a[W_NEXT_V];
  wire next_b = walk_pend_b_reg && hit_rd_data_b[W_NEXT_V];

  wire [COUNT_W-1:0] count_a = walk_count_reg + {3'd0, match_a};
  wire [COUNT_W-1:0] count_sum = count_a + {3'd0, match_b};
  wire [COUNT_W-1:0] count_next = (count_sum > STOP_COUNT) ? STOP_COUNT[COUNT_W-1:0] : count_sum;

  wire walk_done = walk_active_reg && (!(next_a || next_b) || (count_next == STOP_COUNT));
  wire walk_continue = walk_active_reg && !walk_done;
  wire walk_free = !walk_active_reg || walk_done;

  // A road is taken only when its result will find room in the result queue.
  wire [2:0] res_after = {1'b0, res_fill} + {2'd0, res_push} - {2'd0, res_valid && res_ready};
  wire take = walk_free && head_valid_reg && (res_after < RES_DEPTH);

  assign queue_pop      = queue_valid && (!head_valid_reg || take);

  // Head read for the road entering the head stage
  assign head_rd_en     = queue_pop && queue_data[Q_FIRE];
  assign head_rd_page   = queue_data[Q_PAGE];
  assign head_rd_bucket = queue_data[Q_BUCKET_LSB+:`TAK_BUCKET_W];

  wire head_fire = head_req_reg[Q_FIRE];
  wire head_v0 = head_fire && head_rd_data[`TAK_HB_V0];
  wire head_v1 = head_fire && head_rd_data[`TAK_HB_V1];

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      head_valid_reg <= 1'b0;
    end else if (queue_pop) begin
      head_valid_reg <= 1'b1;
    end else if (take) begin
      head_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      head_req_reg <= queue_data;
    end
  end

  // Hit reads: a new road starts at its head pair, a running walk follows the
  // next-but-one pointers just returned.
  assign hit_rd_en_a   = take ? head_v0 : (walk_continue && next_a);
  assign hit_rd_en_b   = take ? head_v1 : (walk_continue && next_b);
  assign hit_rd_addr_a = take ? head_rd_data[7:0] : hit_rd_data_a[W_NEXT_LSB+:`TAK_HIDX_W];
  assign hit_rd_addr_b = take ? head_rd_data[16:9] : hit_rd_data_b[W_NEXT_LSB+:`TAK_HIDX_W];
  assign hit_rd_page_a = take ? head_req_reg[Q_PAGE] : walk_page_reg;
  assign hit_rd_page_b = hit_rd_page_a;

  // Kept hits after this cycle's matches
  reg [ENTRY_W-1:0] hits_next[0:KEEP-1];
  integer k;
  always @(*) begin
    for (k = 0; k < KEEP; k = k + 1) begin
      hits_next[k] = walk_hits_reg[k];
      if (match_a && (walk_count_reg == k[COUNT_W-1:0])) begin
        hits_next[k] = {walk_addr_a_reg, hit_rd_data_a[W_COORD_LSB+:`TAK_COORD_W]};
      end
      if (match_b && (count_a == k[COUNT_W-1:0])) begin
        hits_next[k] = {walk_addr_b_reg, hit_rd_data_b[W_COORD_LSB+:`TAK_COORD_W]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      walk_active_reg <= 1'b0;
      walk_pend_a_reg <= 1'b0;
      walk_pend_b_reg <= 1'b0;
    end else if (take) begin
      walk_active_reg <= 1'b1;
      walk_pend_a_reg <= head_v0;
      walk_pend_b_reg <= head_v1;
    end else begin
      walk_active_reg <= walk_continue;
      walk_pend_a_reg <= walk_continue && next_a;
      walk_pend_b_reg <= walk_continue && next_b;
    end
  end

  always @(posedge clk) begin
    if (hit_rd_en_a) begin
      walk_addr_a_reg <= hit_rd_addr_a;
    end
    if (hit_rd_en_b) begin
      walk_addr_b_reg <= hit_rd_addr_b;
    end
    if (take) begin
      walk_page_reg  <= head_req_reg[Q_PAGE];
      walk_ss_reg    <= head_req_reg[Q_SS_LSB+:`TAK_SS_W];
      walk_mask_reg  <= head_req_reg[Q_MASK_LSB+:`TAK_DC_W];
      walk_count_reg <= {COUNT_W{1'b0}};
    end else begin
      walk_count_reg <= count_next;
    end
    for (k = 0; k < KEEP; k = k + 1) begin
      walk_hits_reg[k] <= hits_next[k];
    end
  end

  // Result of a finished road
  genvar e;
  generate
    for (e = 0; e < KEEP; e = e + 1) begin : g_entry
      assign res_in_data[ENTRY_W*e+:ENTRY_W] = hits_next[e];
    end
  endgenerate
  assign res_in_data[KEEP*ENTRY_W+:4] = (count_next > KEEP) ? KEEP[3:0] : count_next;
  assign res_in_data[RES_W-1] = (count_next > KEEP);
  assign res_push = walk_done;

  tak_fifo #(
      .WIDTH  (RES_W),
      .DEPTH  (RES_DEPTH),
      .COUNT_W(2)
  ) u_result (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear_reg),
      .s_valid(res_push),
      .s_ready(res_in_ready),
      .s_data (res_in_data),
      .m_valid(res_valid),
      .m_ready(res_ready),
      .m_data (res_out_data),
      .count  (res_fill)
  );

  assign res_hits = res_out_data[KEEP*ENTRY_W-1:0];
  assign res_count = res_out_data[KEEP*ENTRY_W+:4];
  assign res_over = res_out_data[RES_W-1];

  assign idle = (queue_count == 3'd0) && !head_valid_reg && !walk_active_reg && !res_valid;

endmodule
