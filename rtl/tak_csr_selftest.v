`include "tak_defs.vh"

// Bank self-test. A read-ahead reads the copy words of the range from tak_rw, and
// every non-zero word becomes a check of its eight superstrips, sent into the bank
// tree as check-pattern sends its check, with two checks in flight in alternating
// contexts. Each fired address other than the checked one is looked up in the copy,
// and the errors go into a record FIFO that software sees only up to the last
// finished check.
module tak_csr_selftest #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dp_flush,
    input  wire                             run_set,
    input  wire                             start_allow,
    input  wire                             next_ctx,
    // Register access
    input  wire                             ctrl_write,
    input  wire [                     31:0] write_data,
    input  wire [                      3:0] write_strobe,
    input  wire                             record_pop,
    output wire [                     31:0] ctrl_value,
    output wire [                     31:0] status_value,
    output wire [                     31:0] errors_value,
    output wire [                     31:0] record_value,
    output wire                             busy,
    output wire                             error_flag,
    output wire                             clear,
    // Copy read port of tak_rw
    output wire                             copy_rd_en,
    output wire [          `TAK_ROAD_W-1:0] copy_rd_addr,
    input  wire [       `TAK_PATTERN_W-1:0] copy_rd_data,
    // Checks into the bank tree
    output wire                             tree_valid,
    output wire [          `TAK_KIND_W-1:0] tree_kind,
    output wire [          `TAK_LAYERS-1:0] tree_lane_valid,
    output wire [`TAK_LAYERS*`TAK_SL_W-1:0] tree_data,
    // Fired addresses from tak_penc
    input  wire                             road_valid,
    input  wire [          `TAK_ROAD_W-1:0] road,
    input  wire                             road_done
);

  localparam LAYERS = `TAK_LAYERS;
  localparam SS_W = `TAK_SS_W;
  localparam ROAD_W = `TAK_ROAD_W;
  localparam ADDR_W = `TAK_ST_COUNT_W;
  localparam CHECK_W = LAYERS * SS_W;
  localparam DATA_W = LAYERS * `TAK_SL_W;
  localparam RECORD_W = `TAK_STK_W + 2 * ROAD_W;
  localparam RECORDS = `TAK_ST_RECORDS;
  localparam PTR_W = `TAK_ST_RECORD_PTR_W;
  localparam INDEX_W = PTR_W - 1;
  localparam PENDING_W = ADDR_W;
  localparam ERRORS_W = `TAK_ST_ERRORS_W;
  localparam integer RING_SLOTS = 4;
  localparam RING_PTR_W = $clog2(RING_SLOTS);
  localparam RING_SEQ_W = RING_PTR_W + 1;
  localparam integer CONTEXTS = 2;
  localparam INFLIGHT_W = $clog2(CONTEXTS + 1);
  localparam integer PATTERNS = NUM_BANKS * BANK_PATTERNS;
  localparam [ADDR_W:0] PATTERN_LIMIT = PATTERNS[ADDR_W:0];
  localparam [PTR_W-1:0] FIFO_DEPTH = RECORDS[PTR_W-1:0];
  localparam [RING_SEQ_W-1:0] RING_FULL = RING_SLOTS[RING_SEQ_W-1:0];
  localparam [INFLIGHT_W-1:0] INFLIGHT_FULL = CONTEXTS[INFLIGHT_W-1:0];

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_HIT = 2'd1;
  localparam [1:0] S_TRAILER = 2'd2;

  // The range check and the read-ahead take the holes to be the addresses at or above
  // PATTERNS. Any other build names a module that does not exist, which stops elaboration.
  generate
    if (NUM_BANKS != 1 && BANK_PATTERNS != 512) begin : g_holes_check
      tak_selftest_needs_holes_at_top u_holes_check ();
    end
  endgenerate

  // Registers and status
  reg [ROAD_W-1:0] first_reg;
  reg [ADDR_W-1:0] count_reg;
  reg busy_reg;
  reg done_reg;
  reg aborted_reg;
  reg refused_reg;
  reg lost_reg;
  reg [ERRORS_W-1:0] errors_reg;
  reg [ADDR_W-1:0] current_reg;
  reg [ADDR_W-1:0] end_reg;

  // Read-ahead
  reg [ADDR_W-1:0] next_read_reg;
  reg ahead1_valid_reg;
  reg [ROAD_W-1:0] ahead1_addr_reg;
  reg ahead2_valid_reg;
  reg [ROAD_W-1:0] ahead2_addr_reg;
  reg copy_en_reg;
  reg [ROAD_W-1:0] copy_addr_reg;

  // Check ring
  reg [ROAD_W-1:0] check_addr_reg[0:RING_SLOTS-1];
  reg [CHECK_W-1:0] check_ss_reg[0:RING_SLOTS-1];
  reg [RING_SEQ_W-1:0] head_reg;
  reg [RING_SEQ_W-1:0] issue_reg;
  reg [RING_SEQ_W-1:0] tail_reg;
  reg [INFLIGHT_W-1:0] inflight_reg;
  reg issue_ctx_reg;
  reg [1:0] issue_state_reg;

  reg out_valid_reg;
  reg [`TAK_KIND_W-1:0] out_kind_reg;
  reg [LAYERS-1:0] out_lane_valid_reg;
  reg [DATA_W-1:0] out_data_reg;

  // Fired stream
  reg checked_done_reg;
  reg lookup1_reg;
  reg missing1_reg;
  reg end1_reg;
  reg [ROAD_W-1:0] road1_reg;
  reg lookup2_reg;
  reg missing2_reg;
  reg end2_reg;
  reg [ROAD_W-1:0] road2_reg;

  // Record FIFO
  reg [RECORD_W-1:0] record_reg[0:RECORDS-1];
  reg [PTR_W-1:0] record_write_reg;
  reg [PTR_W-1:0] record_commit_reg;
  reg [PTR_W-1:0] record_read_reg;
  reg keep_reg;
  reg [PENDING_W-1:0] pending_count_reg;
  reg pending_lost_reg;

  // Control word as read, and the write merged into it by byte lanes
  reg [31:0] ctrl_word;
  always @(*) begin
    ctrl_word = 32'd0;
    ctrl_word[`TAK_STC_FIRST] = first_reg;
    ctrl_word[`TAK_STC_COUNT] = count_reg;
  end

  wire [31:0] write_bytes = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };
  wire [31:0] ctrl_merged = (ctrl_word & ~write_bytes) | (write_data & write_bytes);
  wire unused_ctrl_merged = |ctrl_merged;

  // Start write, judged on the merged fields
  wire start_request = ctrl_write && write_bytes[`TAK_STC_START] && write_data[`TAK_STC_START];
  wire [ROAD_W-1:0] first_merged = ctrl_merged[`TAK_STC_FIRST];
  wire [ADDR_W-1:0] count_merged = ctrl_merged[`TAK_STC_COUNT];
  wire [ADDR_W:0] range_end = {2'b00, first_merged} + {1'b0, count_merged};
  wire start_accept = start_request && start_allow && (count_merged != {ADDR_W{1'b0}}) &&
      (range_end <= PATTERN_LIMIT);
  wire start_refuse = start_request && !start_accept;

  wire abort = busy_reg && (dp_flush || run_set);
  wire active = busy_reg && !abort;
  wire take_road = road_valid && active;
  wire take_done = road_done && active;

  // Ring head, the check being read out
  wire [RING_PTR_W-1:0] head = head_reg[RING_PTR_W-1:0];
  wire [RING_SEQ_W-1:0] ring_count = tail_reg - head_reg;
  wire [ROAD_W-1:0] checked_addr = check_addr_reg[head];
  wire [CHECK_W-1:0] checked_ss = check_ss_reg[head];

  // Stage 0, on the penc outputs
  wire own = (road == checked_addr);
  wire above = (road > checked_addr);
  wire missing0 = !checked_done_reg && ((take_road && above) || take_done);
  wire lookup0 = take_road && !own;

  // Stage 2, on the RAM output
  reg [CHECK_W-1:0] copy_ss;
  integer l;
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      copy_ss[l*SS_W+:SS_W] = copy_rd_data[l*`TAK_LWORD_W+:SS_W];
    end
  end

  wire zero = ~|copy_rd_data;
  wire duplicate = !zero && (copy_ss == checked_ss);
  wire extra = lookup2_reg && !duplicate;
  wire commit = end2_reg;
  wire push = ahead2_valid_reg && !zero;

  // Records of this cycle, the kind 1 record first. A pop in this cycle makes no room.
  wire [RECORD_W-1:0] missing_record = {`TAK_STK_MISSING, {ROAD_W{1'b0}}, checked_addr};
  wire [RECORD_W-1:0] extra_record = {`TAK_STK_EXTRA, road2_reg, checked_addr};
  wire [PTR_W-1:0] used = record_write_reg - record_read_reg;
  wire first_present = missing2_reg || extra;
  wire second_present = missing2_reg && extra;
  wire keep0 = first_present && keep_reg && (used < FIFO_DEPTH);
  wire keep1 = second_present && keep0 && (used < FIFO_DEPTH - 1'b1);
  wire lost_now = (first_present && !keep0) || (second_present && !keep1);
  wire [1:0] record_count = {1'b0, missing2_reg} + {1'b0, extra};
  wire [1:0] kept_count = {1'b0, keep0} + {1'b0, keep1};
  wire [PTR_W-1:0] write_next = record_write_reg + {{(PTR_W - 2) {1'b0}}, kept_count};
  wire [RECORD_W-1:0] first_record = missing2_reg ? missing_record : extra_record;

  wire [PENDING_W:0] check_records = {1'b0, pending_count_reg} + {{(PENDING_W - 1) {1'b0}}, record_count};
  wire [ERRORS_W:0] errors_sum = {1'b0, errors_reg} + {{(ERRORS_W - PENDING_W) {1'b0}}, check_records};
  wire [ERRORS_W-1:0] errors_next = errors_sum[ERRORS_W] ? {ERRORS_W{1'b1}} : errors_sum[ERRORS_W-1:0];

  // Read-ahead and issue
  wire [RING_SEQ_W-1:0] ahead_load = ring_count + {{(RING_SEQ_W - 1) {1'b0}}, ahead1_valid_reg} +
      {{(RING_SEQ_W - 1) {1'b0}}, ahead2_valid_reg};
  wire request = active && (next_read_reg != end_reg) && !lookup0 && (ahead_load < RING_FULL);
  wire issue_go = (issue_state_reg == S_IDLE) && active && (inflight_reg != INFLIGHT_FULL) &&
      (issue_reg != tail_reg);

  // End of the run, and the lowest address left after this cycle
  wire [RING_SEQ_W-1:0] count_after = ring_count - {{(RING_SEQ_W - 1) {1'b0}}, commit};
  wire [RING_PTR_W-1:0] head_after = head + {{(RING_PTR_W - 1) {1'b0}}, commit};
  wire finish = busy_reg && (next_read_reg == end_reg) && !ahead1_valid_reg && !push &&
      (count_after == {RING_SEQ_W{1'b0}});

  reg [ADDR_W-1:0] current_after;
  reg [ADDR_W-1:0] current_now;
  always @(*) begin
    if (count_after != {RING_SEQ_W{1'b0}}) begin
      current_after = {1'b0, check_addr_reg[head_after]};
    end else if (push) begin
      current_after = {1'b0, ahead2_addr_reg};
    end else if (ahead1_valid_reg) begin
      current_after = {1'b0, ahead1_addr_reg};
    end else begin
      current_after = next_read_reg;
    end
    if (ring_count != {RING_SEQ_W{1'b0}}) begin
      current_now = {1'b0, checked_addr};
    end else if (ahead2_valid_reg) begin
      current_now = {1'b0, ahead2_addr_reg};
    end else if (ahead1_valid_reg) begin
      current_now = {1'b0, ahead1_addr_reg};
    end else begin
      current_now = next_read_reg;
    end
  end

  // Status and fields
  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg   <= {ROAD_W{1'b0}};
      count_reg   <= {ADDR_W{1'b0}};
      busy_reg    <= 1'b0;
      done_reg    <= 1'b0;
      aborted_reg <= 1'b0;
      refused_reg <= 1'b0;
      current_reg <= {ADDR_W{1'b0}};
    end else begin
      if (ctrl_write && !start_refuse) begin
        first_reg <= first_merged;
        count_reg <= count_merged;
      end
      if (start_accept) begin
        busy_reg    <= 1'b1;
        current_reg <= {1'b0, first_merged};
      end else if (finish || abort) begin
        busy_reg    <= 1'b0;
        current_reg <= current_after;
      end
      // A run that ends at the edge of a refused start keeps its outcome
      if (finish) begin
        done_reg <= 1'b1;
      end else if (start_request) begin
        done_reg <= 1'b0;
      end
      if (abort && !finish) begin
        aborted_reg <= 1'b1;
      end else if (start_request) begin
        aborted_reg <= 1'b0;
      end
      if (start_accept) begin
        refused_reg <= 1'b0;
      end else if (start_refuse) begin
        refused_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start_accept) begin
      end_reg       <= range_end[ADDR_W-1:0];
      next_read_reg <= {1'b0, first_merged};
      issue_ctx_reg <= next_ctx;
    end else begin
      if (request) begin
        next_read_reg <= next_read_reg + 1'b1;
      end
      if (issue_go) begin
        issue_ctx_reg <= !issue_ctx_reg;
      end
    end
  end

  // Read-ahead requests and the copy port
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ahead1_valid_reg <= 1'b0;
      ahead1_addr_reg  <= {ROAD_W{1'b0}};
      ahead2_valid_reg <= 1'b0;
      ahead2_addr_reg  <= {ROAD_W{1'b0}};
    end else begin
      ahead1_valid_reg <= request;
      if (request) begin
        ahead1_addr_reg <= next_read_reg[ROAD_W-1:0];
      end
      ahead2_valid_reg <= ahead1_valid_reg;
      ahead2_addr_reg  <= ahead1_addr_reg;
    end
  end

  // The port is driven from flops, a lookup taking it over the read-ahead
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_en_reg   <= 1'b0;
      copy_addr_reg <= {ROAD_W{1'b0}};
    end else begin
      copy_en_reg <= lookup0 || request;
      if (lookup0 || request) begin
        copy_addr_reg <= lookup0 ? road : next_read_reg[ROAD_W-1:0];
      end
    end
  end

  // Check ring
  always @(posedge clk) begin
    if (push) begin
      check_addr_reg[tail_reg[RING_PTR_W-1:0]] <= ahead2_addr_reg;
      check_ss_reg[tail_reg[RING_PTR_W-1:0]]   <= copy_ss;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      head_reg     <= {RING_SEQ_W{1'b0}};
      issue_reg    <= {RING_SEQ_W{1'b0}};
      tail_reg     <= {RING_SEQ_W{1'b0}};
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else begin
      if (commit) begin
        head_reg <= head_reg + 1'b1;
      end
      if (issue_state_reg == S_HIT) begin
        issue_reg <= issue_reg + 1'b1;
      end
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, issue_go} -
          {{(INFLIGHT_W - 1) {1'b0}}, take_done};
    end
  end

  // Check beats: header, one hit beat with the superstrips on all lanes, trailer
  wire [`TAK_DESC_W-1:0] descriptor;
  assign descriptor[`TAK_D_TAG]                     = {`TAK_TAG_W{1'b0}};
  assign descriptor[`TAK_D_GEN]                     = {`TAK_GEN_W{1'b0}};
  assign descriptor[`TAK_D_CTX]                     = issue_ctx_reg;
  assign descriptor[`TAK_D_EIGHT]                   = 1'b1;
  assign descriptor[`TAK_D_THRESHOLD]               = 4'd8;
  assign descriptor[`TAK_D_REQUIRED]                = {LAYERS{1'b1}};
  assign descriptor[`TAK_D_DCW]                     = {(LAYERS * `TAK_DC_W) {1'b0}};
  assign descriptor[`TAK_D_BITMAP_EN]               = 1'b0;
  assign descriptor[`TAK_D_RECOVERY_EN]             = 1'b0;
  assign descriptor[`TAK_D_MON_EN]                  = 1'b0;
  assign descriptor[`TAK_D_CAP]                     = 8'd0;
  assign descriptor[`TAK_D_SHARE]                   = 4'd0;
  assign descriptor[`TAK_D_CHECK]                   = 1'b1;
  assign descriptor[`TAK_D_SELFTEST]                = 1'b1;
  assign descriptor[`TAK_D_CHAIN_ID]                = 4'd0;
  assign descriptor[`TAK_D_CHAIN_UP]                = 1'b0;
  assign descriptor[`TAK_D_CHAIN_DOWN]              = 1'b0;
  assign descriptor[`TAK_DESC_W-1:`TAK_D_SPARE_LSB] = {(`TAK_DESC_W - `TAK_D_SPARE_LSB) {1'b0}};

  wire [CHECK_W-1:0] issue_ss = check_ss_reg[issue_reg[RING_PTR_W-1:0]];
  reg [`TAK_SL_W-1:0] hit_lane;
  reg [DATA_W-1:0] hit_data;
  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      hit_lane = {`TAK_SL_W{1'b0}};
      hit_lane[`TAK_SL_SS] = issue_ss[l*SS_W+:SS_W];
      hit_data[l*`TAK_SL_W+:`TAK_SL_W] = hit_lane;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      issue_state_reg <= S_IDLE;
    end else begin
      case (issue_state_reg)
        S_IDLE: begin
          if (issue_go) begin
            issue_state_reg <= S_HIT;
          end
        end
        S_HIT:   issue_state_reg <= S_TRAILER;
        default: issue_state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg      <= 1'b0;
      out_kind_reg       <= `TAK_K_DATA;
      out_lane_valid_reg <= {LAYERS{1'b0}};
      out_data_reg       <= {DATA_W{1'b0}};
    end else if (issue_go) begin
      out_valid_reg      <= 1'b1;
      out_kind_reg       <= `TAK_K_HDR;
      out_lane_valid_reg <= {LAYERS{1'b0}};
      out_data_reg       <= {{(DATA_W - `TAK_DESC_W) {1'b0}}, descriptor};
    end else if (issue_state_reg == S_HIT) begin
      out_valid_reg      <= 1'b1;
      out_kind_reg       <= `TAK_K_DATA;
      out_lane_valid_reg <= {LAYERS{1'b1}};
      out_data_reg       <= hit_data;
    end else if (issue_state_reg == S_TRAILER) begin
      out_valid_reg      <= 1'b1;
      out_kind_reg       <= `TAK_K_TRL;
      out_lane_valid_reg <= {LAYERS{1'b0}};
      out_data_reg       <= {DATA_W{1'b0}};
    end else begin
      out_valid_reg      <= 1'b0;
      out_kind_reg       <= `TAK_K_DATA;
      out_lane_valid_reg <= {LAYERS{1'b0}};
      out_data_reg       <= {DATA_W{1'b0}};
    end
  end

  // Fired stream stages
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      checked_done_reg <= 1'b0;
      lookup1_reg      <= 1'b0;
      missing1_reg     <= 1'b0;
      end1_reg         <= 1'b0;
      road1_reg        <= {ROAD_W{1'b0}};
      lookup2_reg      <= 1'b0;
      missing2_reg     <= 1'b0;
      end2_reg         <= 1'b0;
      road2_reg        <= {ROAD_W{1'b0}};
    end else begin
      if (take_done) begin
        checked_done_reg <= 1'b0;
      end else if (take_road && (own || above)) begin
        checked_done_reg <= 1'b1;
      end
      lookup1_reg  <= lookup0;
      missing1_reg <= missing0;
      end1_reg     <= take_done;
      road1_reg    <= road;
      lookup2_reg  <= lookup1_reg;
      missing2_reg <= missing1_reg;
      end2_reg     <= end1_reg;
      road2_reg    <= road1_reg;
    end
  end

  // Record FIFO
  always @(posedge clk) begin
    if (keep0) begin
      record_reg[record_write_reg[INDEX_W-1:0]] <= first_record;
    end
    if (keep1) begin
      record_reg[record_write_reg[INDEX_W-1:0]+1'b1] <= extra_record;
    end
  end

  wire record_ready = (record_read_reg != record_commit_reg);

  always @(posedge clk) begin
    if (!rst_n || start_accept) begin
      record_write_reg  <= {PTR_W{1'b0}};
      record_commit_reg <= {PTR_W{1'b0}};
      record_read_reg   <= {PTR_W{1'b0}};
    end else begin
      if (commit) begin
        record_write_reg  <= write_next;
        record_commit_reg <= write_next;
      end else if (abort) begin
        record_write_reg <= record_commit_reg;
      end else begin
        record_write_reg <= write_next;
      end
      if (record_pop && record_ready) begin
        record_read_reg <= record_read_reg + 1'b1;
      end
    end
  end

  // Counts of the check in stage 2, added to the run's counts at its commit
  always @(posedge clk) begin
    if (!rst_n) begin
      errors_reg        <= {ERRORS_W{1'b0}};
      lost_reg          <= 1'b0;
      keep_reg          <= 1'b0;
      pending_count_reg <= {PENDING_W{1'b0}};
      pending_lost_reg  <= 1'b0;
    end else if (start_accept) begin
      errors_reg        <= {ERRORS_W{1'b0}};
      lost_reg          <= 1'b0;
      keep_reg          <= 1'b1;
      pending_count_reg <= {PENDING_W{1'b0}};
      pending_lost_reg  <= 1'b0;
    end else begin
      if (lost_now) begin
        keep_reg <= 1'b0;
      end
      if (commit) begin
        errors_reg        <= errors_next;
        lost_reg          <= lost_reg || pending_lost_reg || lost_now;
        pending_count_reg <= {PENDING_W{1'b0}};
        pending_lost_reg  <= 1'b0;
      end else if (abort) begin
        pending_count_reg <= {PENDING_W{1'b0}};
        pending_lost_reg  <= 1'b0;
      end else begin
        pending_count_reg <= check_records[PENDING_W-1:0];
        pending_lost_reg  <= pending_lost_reg || lost_now;
      end
    end
  end

  // Register words
  wire pass = done_reg && (errors_reg == {ERRORS_W{1'b0}});
  wire [ADDR_W-1:0] current = busy_reg ? current_now : current_reg;
  wire [RECORD_W-1:0] record_head = record_reg[record_read_reg[INDEX_W-1:0]];

  reg [31:0] status_word;
  reg [31:0] errors_word;
  reg [31:0] record_word;
  always @(*) begin
    status_word = 32'd0;
    status_word[`TAK_STS_CURRENT] = current;
    status_word[`TAK_STS_BUSY] = busy_reg;
    status_word[`TAK_STS_DONE] = done_reg;
    status_word[`TAK_STS_PASS] = pass;
    status_word[`TAK_STS_REFUSED] = refused_reg;
    status_word[`TAK_STS_ABORTED] = aborted_reg;
    status_word[`TAK_STS_LOST] = lost_reg;

    errors_word = 32'd0;
    errors_word[`TAK_STE_COUNT] = errors_reg;

    record_word = 32'd0;
    if (record_ready) begin
      record_word[`TAK_STR_A] = record_head[ROAD_W-1:0];
      record_word[`TAK_STR_B] = record_head[2*ROAD_W-1:ROAD_W];
      record_word[`TAK_STR_KIND] = record_head[RECORD_W-1-:`TAK_STK_W];
      record_word[`TAK_STR_VALID] = 1'b1;
    end
  end

  // Outputs
  assign ctrl_value = ctrl_word;
  assign status_value = status_word;
  assign errors_value = errors_word;
  assign record_value = record_word;
  assign busy = busy_reg;
  assign error_flag = commit && (check_records != {(PENDING_W + 1) {1'b0}});
  assign clear = busy_reg && run_set;
  assign copy_rd_en = copy_en_reg;
  assign copy_rd_addr = copy_addr_reg;
  assign tree_valid = out_valid_reg;
  assign tree_kind = out_kind_reg;
  assign tree_lane_valid = out_lane_valid_reg;
  assign tree_data = out_data_reg;

endmodule
