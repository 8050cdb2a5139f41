// Fired flops at the leaf load of bank and penc, one bank of 16 patterns with both contexts,
// check-pattern events, flush and port reset. Inputs are narrowed to two-bit superstrips and
// the descriptor fields the bank reads. The ingress start gate, the check sequence and the
// idle rule of the load port are modelled here.
`include "tak_defs.vh"

module tak_bank_fired_fv #(
    parameter BANK_PATTERNS = 16
) (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_flush_next,
    // SM stream
    input wire        sm_valid_in,
    input wire [ 1:0] sm_kind_in,
    input wire [ 7:0] sm_lane_valid_in,
    input wire [15:0] sm_ss_in,
    input wire        hdr_eight,
    input wire [ 3:0] hdr_threshold,
    input wire [ 7:0] hdr_required,
    input wire [15:0] hdr_dcw,
    // Check-pattern start, mask and words
    input wire        check_go,
    input wire [ 7:0] check_mask,
    input wire [15:0] check_ss,
    // Pattern writes
    input wire        pat_wr_en,
    input wire [ 5:0] pat_wr_where,
    input wire [31:0] pat_wr_fields,
    input wire        pe_ready
);

  // The bank and penc register the flush from dp_flush_next, and the harness keeps the same copy
  reg  dp_flush_reg;
  always @(posedge clk) dp_flush_reg <= rst_n && dp_flush_next;
  wire dp_flush = dp_flush_reg;

  localparam CAND_W = $clog2(BANK_PATTERNS);

  // Widen the narrow inputs
  reg     [`TAK_LAYERS*`TAK_SL_W-1:0] hit_data;
  reg     [       `TAK_PATTERN_W-1:0] pat_wr_data;
  reg     [`TAK_LAYERS*`TAK_SL_W-1:0] check_hit_data;
  always @* begin
    hit_data       = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    check_hit_data = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    pat_wr_data    = {`TAK_PATTERN_W{1'b0}};
    for (int l = 0; l < `TAK_LAYERS; l = l + 1) begin
      hit_data[32*l+16+:2]       = sm_ss_in[2*l+:2];
      check_hit_data[32*l+16+:2] = check_ss[2*l+:2];
      pat_wr_data[18*l+:2]       = pat_wr_fields[4*l+:2];
      pat_wr_data[18*l+16+:2]    = pat_wr_fields[4*l+2+:2];
    end
  end

  wire [`TAK_ROAD_W-1:0] pat_wr_addr = {pat_wr_where[5], 6'd0, pat_wr_where[4:0]};

  // Ingress side: start gate, framing and context order
  reg                    first_reg = 1'b1;
  reg  [            1:0] busy_reg;
  reg                    open_reg;
  reg                    next_ctx_reg;
  reg  [            1:0] check_state_reg;
  reg  [            7:0] check_mask_reg;
  reg                    load_ok_reg;

  wire                   bank_idle;
  wire                   penc_idle;
  wire [            1:0] ctx_release;
  wire [            1:0] chk_release;
  wire                   chk_done;

  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_HIT = 2'd1;
  localparam [1:0] C_TRL = 2'd2;
  localparam [1:0] C_WAIT = 2'd3;

  wire running = rst_n && !dp_flush;
  wire check_busy = (check_state_reg != C_IDLE);
  wire datapath_idle = !open_reg && (busy_reg == 2'b00) && !check_busy && bank_idle && penc_idle;
  wire check_start = running && check_go && datapath_idle && !sm_valid_in && !pat_wr_en;

  // Descriptors
  reg [`TAK_DESC_W-1:0] event_desc;
  reg [`TAK_DESC_W-1:0] check_desc;
  reg [3:0] mask_count;
  always @* begin
    event_desc = {`TAK_DESC_W{1'b0}};
    event_desc[`TAK_D_CTX] = next_ctx_reg;
    event_desc[`TAK_D_EIGHT] = hdr_eight;
    event_desc[`TAK_D_THRESHOLD] = hdr_threshold;
    event_desc[`TAK_D_REQUIRED] = hdr_required;
    event_desc[`TAK_D_DCW] = hdr_dcw;
    mask_count = 4'd0;
    for (int l = 0; l < `TAK_LAYERS; l = l + 1) mask_count = mask_count + {3'd0, check_mask[l]};
    check_desc = {`TAK_DESC_W{1'b0}};
    check_desc[`TAK_D_CTX] = next_ctx_reg;
    check_desc[`TAK_D_EIGHT] = 1'b1;
    check_desc[`TAK_D_THRESHOLD] = mask_count;
    check_desc[`TAK_D_REQUIRED] = check_mask;
    check_desc[`TAK_D_CHECK] = 1'b1;
  end

  // The bank takes the check sequence while a check is busy, the SM stream otherwise
  reg                             sm_valid;
  reg [          `TAK_KIND_W-1:0] sm_kind;
  reg [          `TAK_LAYERS-1:0] sm_lane_valid;
  reg [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data;
  always @* begin
    sm_valid = sm_valid_in;
    sm_kind = sm_kind_in;
    sm_lane_valid = sm_lane_valid_in;
    sm_data       = (sm_kind_in == `TAK_K_HDR) ? {{(`TAK_LAYERS * `TAK_SL_W - `TAK_DESC_W) {1'b0}}, event_desc} :
        (sm_kind_in == `TAK_K_DATA) ? hit_data : {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    if (check_start) begin
      sm_valid = 1'b1;
      sm_kind = `TAK_K_HDR;
      sm_lane_valid = 8'd0;
      sm_data = {{(`TAK_LAYERS * `TAK_SL_W - `TAK_DESC_W) {1'b0}}, check_desc};
    end else if (check_state_reg == C_HIT) begin
      sm_valid = 1'b1;
      sm_kind = `TAK_K_DATA;
      sm_lane_valid = check_mask_reg;
      sm_data = check_hit_data;
    end else if (check_state_reg == C_TRL) begin
      sm_valid = 1'b1;
      sm_kind = `TAK_K_TRL;
      sm_lane_valid = 8'd0;
      sm_data = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    end
  end

  wire sm_hdr = sm_valid_in && (sm_kind_in == `TAK_K_HDR) && !check_busy && !check_start;
  wire sm_trl = sm_valid_in && (sm_kind_in == `TAK_K_TRL);

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!running) begin
      busy_reg        <= 2'b00;
      open_reg        <= 1'b0;
      next_ctx_reg    <= 1'b0;
      check_state_reg <= C_IDLE;
    end else begin
      busy_reg <= (busy_reg & ~ctx_release) | ({2{sm_hdr}} & {next_ctx_reg, !next_ctx_reg});
      if (sm_hdr) begin
        open_reg     <= 1'b1;
        next_ctx_reg <= !next_ctx_reg;
      end
      if (sm_trl) open_reg <= 1'b0;
      case (check_state_reg)
        C_IDLE:  if (check_start) check_state_reg <= C_HIT;
        C_HIT:   check_state_reg <= C_TRL;
        C_TRL:   check_state_reg <= C_WAIT;
        default: if (chk_done) check_state_reg <= C_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (check_start) begin
      check_mask_reg <= check_mask;
    end
  end

  // The load port takes a beat only while the datapath is idle, and its pattern write
  // follows a cycle later, so two writes can be in the tree at once
  always @(posedge clk) begin
    load_ok_reg <= running && datapath_idle && !sm_valid_in && !check_start;
  end

  always @(posedge clk) begin
    if (first_reg) assume (!rst_n);
    if (sm_valid_in) assume (sm_kind_in != 2'd3);
    if (running) begin
      if (sm_valid_in) assume (!check_busy && !check_start);
      if (sm_hdr) assume (!open_reg && !busy_reg[next_ctx_reg]);
      if (sm_valid_in && sm_kind_in != `TAK_K_HDR) assume (open_reg);
    end
    if (pat_wr_en) assume (load_ok_reg && rst_n && !sm_valid_in && !check_start && !check_busy);
  end

  // Bank and penc
  wire                        pe_valid;
  wire [     `TAK_KIND_W-1:0] pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] pe_data;
  wire                        rd_ctx;
  wire [                 1:0] ctx_read;
  wire                        chk_valid;
  wire [     `TAK_ROAD_W-1:0] chk_road;

  tak_bank_penc_fv #(
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .selftest_busy(1'b0),
      .selftest_clear(1'b0),
      .bank_idle    (bank_idle),
      .penc_idle    (penc_idle),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .ctx_done     (),
      .rd_ctx       (rd_ctx),
      .ctx_read     (ctx_read),
      .pe_valid     (pe_valid),
      .pe_ready     (pe_ready),
      .pe_kind      (pe_kind),
      .pe_data      (pe_data),
      .ctx_release  (ctx_release),
      .chk_valid    (chk_valid),
      .chk_road     (chk_road),
      .chk_done     (chk_done),
      .chk_release  (chk_release)
  );

  // Group pins and pattern flops
  wire group_load = u_dut.u_bank.g_bank[0].u_slice.load_reg;
  wire group_take = u_dut.u_bank.g_bank[0].u_slice.group_take[0];
  wire [BANK_PATTERNS-1:0] group_onehot = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.cand_onehot;
  wire [BANK_PATTERNS-1:0] group_avail = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.avail;
  wire [BANK_PATTERNS*`TAK_BITMAP_W-1:0] group_bitmaps = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.bitmaps;
  wire [BANK_PATTERNS-1:0] group_fired;

  genvar gp;
  generate
    for (gp = 0; gp < BANK_PATTERNS; gp = gp + 1) begin : g_fired
      assign group_fired[gp] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.fired_reg;
    end
  endgenerate

  tak_bank_fired_ref_chk #(
      .WIDTH(BANK_PATTERNS)
  ) u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .rd_ctx       (rd_ctx),
      .ctx_read     (ctx_read),
      .leaf_load    (group_load),
      .leaf_take    (group_take),
      .cand_onehot  (group_onehot),
      .fired        (group_fired),
      .avail        (group_avail),
      .bitmaps      (group_bitmaps)
  );

  // Life of each context: init at the bank input, trailer at the bank input, leaf load, trailer
  // of the readout and release
  reg [1:0] live_reg;
  reg [1:0] loaded_reg;
  reg [1:0] read_reg;
  wire bank_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire bank_hdr_ctx = sm_data[`TAK_D_CTX];

  always @(posedge clk) begin
    if (!running) begin
      live_reg   <= 2'b00;
      loaded_reg <= 2'b00;
      read_reg   <= 2'b00;
    end else begin
      for (int c = 0; c < 2; c = c + 1) begin
        if (ctx_release[c] || chk_release[c]) begin
          live_reg[c]   <= 1'b0;
          loaded_reg[c] <= 1'b0;
          read_reg[c]   <= 1'b0;
        end
        if (group_load && rd_ctx == c) loaded_reg[c] <= 1'b1;
        if (ctx_read[c]) read_reg[c] <= 1'b1;
        if (bank_hdr && bank_hdr_ctx == c) begin
          live_reg[c]   <= 1'b1;
          loaded_reg[c] <= 1'b0;
          read_reg[c]   <= 1'b0;
        end
      end
    end
  end

  // Lemmas for k-induction. The reference leads the group by the three tree stages, so we
  // replay the items in flight on the pattern flops (group stage first) and require the result
  // to meet the reference. The life of each context ties the end markers, the readout state of
  // tak_penc, the leaf, the candidate queue and the PE FIFO together.
  localparam P = BANK_PATTERNS;
  localparam ITEM_W = 1 + `TAK_KIND_W + `TAK_ROAD_ITEM_W;
  localparam [1:0] S_WAIT = 2'd0;
  localparam [1:0] S_PREP = 2'd1;
  localparam [1:0] S_ROADS = 2'd2;
  localparam [1:0] S_FILL = 2'd3;

  // Pattern flops
  wire [P*`TAK_PATTERN_W-1:0] dut_word;
  wire [P-1:0] dut_enable;
  wire [P*8-1:0] dut_match0;
  wire [P*8-1:0] dut_match1;
  wire [P-1:0] dut_kill0;
  wire [P-1:0] dut_kill1;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_flops
      assign dut_word[gp*`TAK_PATTERN_W+:`TAK_PATTERN_W] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.word_reg;
      assign dut_enable[gp] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.enable_reg;
      assign dut_match0[gp*8+:8] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.match0_reg;
      assign dut_match1[gp*8+:8] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.match1_reg;
      assign dut_kill0[gp] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.kill0_reg;
      assign dut_kill1[gp] = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.g_pattern[gp].u_pattern.kill1_reg;
    end
  endgenerate

  // Tree stages in the order they reach the patterns: group, bank, top
  wire [3*8-1:0] stage_hit = {
    u_dut.u_bank.top_hit_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.hit_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.hit_reg
  };
  wire [2:0] stage_init = {
    u_dut.u_bank.top_init_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.init_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.init_reg
  };
  wire [2:0] stage_ctx = {
    u_dut.u_bank.top_ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.ctx_reg
  };
  wire [2:0] stage_wr = {
    u_dut.u_bank.top_wr_reg && (u_dut.u_bank.top_bank_reg == 3'd0),
    u_dut.u_bank.g_bank[0].u_slice.u_stage.wr_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.wr_reg
  };
  wire [3*CAND_W-1:0] stage_addr = {
    u_dut.u_bank.top_addr_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.addr_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.addr_reg
  };
  wire [3*`TAK_PATTERN_W-1:0] stage_payload = {
    u_dut.u_bank.top_payload_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.payload_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.payload_reg
  };
  wire [2:0] stage_end = {
    u_dut.u_bank.top_end_reg, u_dut.u_bank.bank_end_reg, u_dut.u_bank.group_end_reg
  };
  wire [2:0] stage_end_ctx = {
    u_dut.u_bank.top_ctx_reg, u_dut.u_bank.bank_end_ctx_reg, u_dut.u_bank.group_end_ctx_reg
  };
  wire any_write = u_dut.u_bank.top_wr_reg || stage_wr[1] || stage_wr[0];

  function automatic [7:0] lane_match(input [7:0] hit, input [`TAK_PATTERN_W-1:0] payload,
                                      input [`TAK_PATTERN_W-1:0] word);
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1)
      lane_match[k] = hit[k] && (((payload[16*k+:16] ^ word[18*k+:16]) &
            ~{14'd0, word[18*k+16+:2] & payload[128+2*k+:2]}) == 16'd0);
    end
  endfunction

  // Bits the narrowed inputs can set in a pattern word and in a hit payload
  reg [`TAK_PATTERN_W-1:0] word_bits;
  reg [`TAK_PATTERN_W-1:0] hit_bits;
  always @* begin
    word_bits = {`TAK_PATTERN_W{1'b0}};
    hit_bits  = {`TAK_PATTERN_W{1'b0}};
    for (int l = 0; l < `TAK_LAYERS; l = l + 1) begin
      word_bits[18*l+:2] = 2'b11;
      word_bits[18*l+16+:2] = 2'b11;
      hit_bits[16*l+:2] = 2'b11;
      hit_bits[128+2*l+:2] = 2'b11;
    end
  end

  // Replay of the items in flight
  reg [P*`TAK_PATTERN_W-1:0] next_word;
  reg [P-1:0] next_enable;
  reg [P*8-1:0] next_match0;
  reg [P*8-1:0] next_match1;
  reg [`TAK_PATTERN_W-1:0] word;
  reg [7:0] lanes;
  always @* begin
    next_word   = dut_word;
    next_enable = dut_enable;
    next_match0 = dut_match0;
    next_match1 = dut_match1;
    for (int p = 0; p < P; p = p + 1) begin
      for (int s = 0; s < 3; s = s + 1) begin
        word = next_word[p*`TAK_PATTERN_W+:`TAK_PATTERN_W];
        lanes =
            lane_match(stage_hit[8*s+:8], stage_payload[`TAK_PATTERN_W*s+:`TAK_PATTERN_W], word);
        if (stage_init[s] && !stage_ctx[s]) next_match0[p*8+:8] = 8'd0;
        else if (!stage_ctx[s]) next_match0[p*8+:8] = next_match0[p*8+:8] | lanes;
        if (stage_init[s] && stage_ctx[s]) next_match1[p*8+:8] = 8'd0;
        else if (stage_ctx[s]) next_match1[p*8+:8] = next_match1[p*8+:8] | lanes;
        if (stage_wr[s] && stage_addr[CAND_W*s+:CAND_W] == p) begin
          next_word[p*`TAK_PATTERN_W+:`TAK_PATTERN_W] = stage_payload[`TAK_PATTERN_W*s+:`TAK_PATTERN_W];
          next_enable[p] = |stage_payload[`TAK_PATTERN_W*s+:`TAK_PATTERN_W];
        end
      end
    end
  end

  // Items and end markers of each context in the tree
  reg [2:0] item_at[0:1];
  reg [1:0] init_flying;
  reg [1:0] marker_count[0:1];
  always @* begin
    for (int c = 0; c < 2; c = c + 1) begin
      marker_count[c] = 2'd0;
      for (int s = 0; s < 3; s = s + 1) begin
        item_at[c][s] = (stage_hit[8*s+:8] != 8'd0 || stage_init[s]) && stage_ctx[s] == c;
        if (stage_end[s] && stage_end_ctx[s] == c) marker_count[c] = marker_count[c] + 2'd1;
      end
      init_flying[c] = |(stage_init & (c ? stage_ctx : ~stage_ctx));
    end
  end

  // Firing rule copies
  wire [63:0] desc_of[0:1];
  assign desc_of[0] = u_dut.u_bank.desc0_reg;
  assign desc_of[1] = u_dut.u_bank.desc1_reg;
  wire [63:0] rule_desc = desc_of[u_dut.u_bank.rd_ctx_reg];
  wire [3:0] rule_threshold = (rule_desc[`TAK_D_THRESHOLD] == 4'd0) ? 4'd1 : rule_desc[`TAK_D_THRESHOLD];
  wire [7:0] rule_active = rule_desc[`TAK_D_EIGHT] ? 8'hFF : 8'h3F;
  wire [7:0] rule_required = rule_desc[`TAK_D_REQUIRED] & rule_active;
  wire [20:0] rule_top = {
    u_dut.u_bank.rd_ctx_reg,
    u_dut.u_bank.rd_threshold_reg,
    u_dut.u_bank.rd_required_reg,
    u_dut.u_bank.rd_active_reg
  };
  wire [20:0] rule_bank = {
    u_dut.u_bank.g_bank[0].u_slice.u_stage.rd_ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.threshold_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.required_reg,
    u_dut.u_bank.g_bank[0].u_slice.u_stage.active_reg
  };
  wire [20:0] rule_group = {
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.rd_ctx_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.threshold_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.required_reg,
    u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_stage.active_reg
  };
  wire [1:0] settle = u_dut.u_bank.settle_reg;

  // Readout state
  wire [1:0] pstate = u_dut.u_penc.state_reg;
  wire [1:0] fill = u_dut.u_penc.fill_reg;
  wire pc = u_dut.u_penc.rd_ctx_reg;
  wire fill_first = (pstate == S_FILL) && (fill == 2'd0);
  wire in_readout = (pstate == S_ROADS) || ((pstate == S_FILL) && (fill == 2'd1));
  wire leaf_valid = u_dut.u_bank.g_bank[0].u_slice.g_group[0].u_group.u_leaf.valid_reg;
  wire head_valid = u_dut.u_bank.g_bank[0].u_slice.head_valid_reg;
  wire tail_valid = u_dut.u_bank.g_bank[0].u_slice.tail_valid_reg;
  wire [P-1:0] lowest_avail = group_avail & (~group_avail + 1'b1);
  wire [P-1:0] read_kill = pc ? dut_kill1 : dut_kill0;

  // Trailers in the PE FIFO
  wire [ITEM_W-1:0] fifo_mem[0:2];
  assign fifo_mem[0] = u_dut.u_penc.u_out.mem_reg[0];
  assign fifo_mem[1] = u_dut.u_penc.u_out.mem_reg[1];
  assign fifo_mem[2] = u_dut.u_penc.u_out.mem_reg[2];
  wire [1:0] fifo_rd = u_dut.u_penc.u_out.rd_ptr_reg;
  wire [1:0] fifo_wr = u_dut.u_penc.u_out.wr_ptr_reg;
  wire [1:0] fifo_count = u_dut.u_penc.u_out.count_reg;
  reg [1:0] fifo_trailers[0:1];
  reg [1:0] slot;
  always @* begin
    fifo_trailers[0] = 2'd0;
    fifo_trailers[1] = 2'd0;
    for (int i = 0; i < 3; i = i + 1) begin
      slot = (fifo_rd + i) % 3;
      if (i < fifo_count && fifo_mem[slot][`TAK_ROAD_ITEM_W+:`TAK_KIND_W] == `TAK_K_TRL)
        fifo_trailers[fifo_mem[slot][ITEM_W-1]] = fifo_trailers[fifo_mem[slot][ITEM_W-1]] + 2'd1;
    end
  end

  // verilog_format: off
  always @(posedge clk) begin
    if (!first_reg) begin
      // Ingress side and the bank's context records
      for (int c = 0; c < 2; c = c + 1) begin
        if (busy_reg[c]) assert (live_reg[c]);
        if (live_reg[c]) assert (busy_reg[c] || (check_busy && next_ctx_reg == c));
        if (live_reg[c]) assert (u_chk.known_reg[c]);
        assert (u_dut.u_bank.ctx_busy_reg[c] == (busy_reg[c] || (check_busy && next_ctx_reg == c)));
        if (loaded_reg[c]) assert (live_reg[c] && u_chk.ended_reg[c]);
        if (read_reg[c]) assert (loaded_reg[c]);
        if (live_reg[c]) assert (desc_of[c][`TAK_D_CHECK] == (check_busy && next_ctx_reg == c));
        if (u_dut.u_penc.chk_release_reg[c]) assert (check_state_reg == C_WAIT && next_ctx_reg == c);
        if (u_dut.u_penc.release_reg[c] || fifo_trailers[c] != 2'd0) assert (busy_reg[c]);
      end
      if (check_busy)
        assert (busy_reg == 2'b00 && !open_reg && live_reg[next_ctx_reg] &&
                u_dut.u_bank.load_ctx_reg == next_ctx_reg);
      if (check_busy) assert (u_chk.ended_reg[next_ctx_reg] == (check_state_reg == C_WAIT));
      if (open_reg)
        assert (live_reg[!next_ctx_reg] && !u_chk.ended_reg[!next_ctx_reg] &&
                u_dut.u_bank.load_ctx_reg == !next_ctx_reg);
      for (int c = 0; c < 2; c = c + 1) begin
        if (live_reg[c] && !u_chk.ended_reg[c])
          assert ((open_reg && c != next_ctx_reg) ||
                  (check_busy && check_state_reg != C_WAIT && c == next_ctx_reg));
      end
      if (load_ok_reg) assert (live_reg == 2'b00);
      assert (u_dut.u_bank.load_ctx_reg == u_chk.load_ctx_reg);

      // End markers and items of each context in the tree
      for (int c = 0; c < 2; c = c + 1) begin
        if (live_reg[c] && u_chk.ended_reg[c] && !read_reg[c])
          assert ({1'b0, marker_count[c]} + {2'd0, u_dut.u_bank.ctx_done_reg[c]} == 3'd1);
        else assert (marker_count[c] == 2'd0 && !u_dut.u_bank.ctx_done_reg[c]);
        if (item_at[c] != 3'b000) assert (live_reg[c]);
        if (item_at[c][2]) assert (!u_chk.ended_reg[c]);
        if (item_at[c][1] && u_chk.ended_reg[c]) assert (stage_end[2] && stage_end_ctx[2] == c);
        if (item_at[c][0] && u_chk.ended_reg[c])
          assert ((stage_end[2] && stage_end_ctx[2] == c) ||
                  (stage_end[1] && stage_end_ctx[1] == c));
      end

      // Pattern writes pass ahead of every marker, so none is in flight once a context is done
      if (u_dut.u_bank.top_wr_reg) assert (stage_end == 3'b000);
      if (stage_wr[1]) assert (stage_end[1:0] == 2'b00);
      if (stage_wr[0]) assert (!stage_end[0]);
      if (any_write) assert (u_dut.u_bank.ctx_done_reg == 2'b00 && loaded_reg == 2'b00);

      // Narrow words and payloads
      for (int p = 0; p < P; p = p + 1) assert ((u_chk.word_reg[p] & ~word_bits) == 144'd0);
      for (int s = 0; s < 3; s = s + 1) begin
        if (stage_wr[s]) assert ((stage_payload[144*s+:144] & ~word_bits) == 144'd0);
        if (stage_hit[8*s+:8] != 8'd0) assert ((stage_payload[144*s+:144] & ~hit_bits) == 144'd0);
      end

      // Pattern flops with the items in flight meet the reference
      assert (next_enable == u_chk.enable_reg);
      for (int p = 0; p < P; p = p + 1) begin
        if (u_chk.enable_reg[p])
          assert (next_word[p*`TAK_PATTERN_W+:`TAK_PATTERN_W] == u_chk.word_reg[p]);
        if (u_chk.enable_reg[p] && live_reg[0])
          assert (next_match0[p*8+:8] == u_chk.match_reg[0][p]);
        if (u_chk.enable_reg[p] && live_reg[1])
          assert (next_match1[p*8+:8] == u_chk.match_reg[1][p]);
      end
      for (int c = 0; c < 2; c = c + 1) begin
        if (live_reg[c]) begin
          assert (desc_of[c][`TAK_D_DCW] == u_chk.dcw_reg[c]);
          assert (desc_of[c][`TAK_D_EIGHT] == u_chk.eight_reg[c]);
          assert (desc_of[c][`TAK_D_THRESHOLD] == u_chk.threshold_reg[c]);
          assert (desc_of[c][`TAK_D_REQUIRED] == u_chk.required_reg[c]);
        end
      end

      // Kill flops: clear from the init to the load, then the roads taken
      if (live_reg[0] && !loaded_reg[0] && !init_flying[0]) assert (dut_kill0 == {P{1'b0}});
      if (live_reg[1] && !loaded_reg[1] && !init_flying[1]) assert (dut_kill1 == {P{1'b0}});
      if (loaded_reg[0] && !read_reg[0]) assert (dut_kill0 == u_chk.taken_reg);
      if (loaded_reg[1] && !read_reg[1]) assert (dut_kill1 == u_chk.taken_reg);

      // Firing rule copies settle behind the readout context
      if (settle != 2'd0)
        assert (rule_top == {u_dut.u_bank.rd_ctx_reg, rule_threshold, rule_required, rule_active});
      if (settle[1]) assert (rule_bank == rule_top);
      if (settle == 2'd3) assert (rule_group == rule_top);

      // Readout sequence
      assert (fill == 2'd0 || (pstate == S_FILL && fill == 2'd1) ||
              (pstate == S_ROADS && fill == 2'd2));
      assert (group_load == fill_first);
      if (pstate == S_PREP || fill_first) assert (u_dut.u_bank.ctx_done_reg[pc] && !loaded_reg[pc]);
      if (in_readout) assert (u_dut.u_bank.ctx_done_reg[pc] && loaded_reg[pc] && !read_reg[pc]);
      for (int c = 0; c < 2; c = c + 1) begin
        if (loaded_reg[c] && !read_reg[c]) assert (pc == c && in_readout);
      end
      if (pstate == S_FILL || pstate == S_ROADS) assert (settle == 2'd3 && u_dut.u_bank.rd_ctx_reg == pc);
      assert (u_chk.reading_reg == in_readout);
      if (u_chk.reading_reg) assert (u_chk.read_ctx_reg == pc);
      if (pstate == S_FILL || pstate == S_ROADS) assert (group_fired == u_chk.expected[pc]);

      // Leaf and candidate queue
      if (tail_valid) assert (head_valid);
      if (!in_readout) assert (!leaf_valid && !head_valid && !tail_valid);
      if (pstate == S_FILL) assert (!head_valid && !tail_valid);
      if (in_readout) assert (leaf_valid == (group_avail != {P{1'b0}}));
      if (in_readout && leaf_valid) assert (group_onehot == lowest_avail);
      if (pstate == S_ROADS && !head_valid) assert (!tail_valid && !leaf_valid);

      // PE FIFO and release
      assert (fifo_rd != 2'd3 && fifo_wr != 2'd3);
      assert ({1'b0, fifo_wr} == (({1'b0, fifo_rd} + {1'b0, fifo_count}) % 3'd3));
      for (int c = 0; c < 2; c = c + 1) begin
        assert ({1'b0, fifo_trailers[c]} + {2'd0, u_dut.u_penc.release_reg[c]} +
                {2'd0, u_dut.u_penc.chk_release_reg[c]} == {2'd0, live_reg[c] && read_reg[c]});
      end
    end
  end
  // verilog_format: on

  // The leaf proof assumes a take only of a valid candidate and never with a load
  always @(posedge clk) begin
    if (running && group_take) assert (leaf_valid && !group_load);
  end

  // Scenes: a leaf load with fired patterns in each context, of a check, after a flush that
  // dropped an event, and while the next event's items are in the tree
  reg flushed_reg;
  always @(posedge clk) begin
    if (!rst_n) flushed_reg <= 1'b0;
    else if (dp_flush && live_reg != 2'b00) flushed_reg <= 1'b1;
  end

  wire fired_load = running && group_load && (group_fired != {P{1'b0}});
  always @(posedge clk) begin
    cover (fired_load && !rd_ctx);
    cover (fired_load && rd_ctx);
    cover (fired_load && desc_of[rd_ctx][`TAK_D_CHECK]);
    cover (fired_load && flushed_reg);
    cover (fired_load && item_at[!rd_ctx] != 3'b000);
  end


`ifdef FORMAL
  always @* begin
    if (!first_reg) copy_bank : assert (dp_flush == u_dut.u_bank.dp_flush_reg);
  end
`endif

endmodule
