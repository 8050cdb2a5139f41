// Bank and penc of one bank of up to 32 patterns with both contexts, check-pattern events, flush and port reset.
// Inputs are narrowed to two-bit superstrips and the descriptor fields the bank reads. The
// ingress start gate, the check sequence and the idle rule of the load port are modelled here.
`include "tak_defs.vh"

module tak_bank_fv #(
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
    input wire [ 1:0] hdr_tag,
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
    input wire        pe_ready,
    // Fired set of an event, taken at its header when the group is abstract
    input wire [15:0] given_set
);

  // The bank and penc register the flush from dp_flush_next, and the harness keeps the same copy
  reg  dp_flush_reg;
  always @(posedge clk) dp_flush_reg <= rst_n && dp_flush_next;
  wire dp_flush = dp_flush_reg;

  localparam NUM_BANKS = 1;
  // Largest event: header, two hit beats and the trailer
  localparam MAX_HIT_BEATS = 2;

  // Widen the narrow inputs
  reg  [`TAK_LAYERS*`TAK_SL_W-1:0] hit_data;
  reg  [     `TAK_PATTERN_W-1:0] pat_wr_data;
  reg  [`TAK_LAYERS*`TAK_SL_W-1:0] check_hit_data;
  integer l;
  always @* begin
    hit_data       = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    check_hit_data = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    pat_wr_data    = {`TAK_PATTERN_W{1'b0}};
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      hit_data[32*l+16+:2]       = sm_ss_in[2*l+:2];
      check_hit_data[32*l+16+:2] = check_ss[2*l+:2];
      pat_wr_data[18*l+:2]       = pat_wr_fields[4*l+:2];
      pat_wr_data[18*l+16+:2]    = pat_wr_fields[4*l+2+:2];
    end
  end

  wire [`TAK_ROAD_W-1:0] pat_wr_addr = {pat_wr_where[5], 6'd0, pat_wr_where[4:0]};

  // Ingress side: start gate, framing and context order
  reg       first_reg = 1'b1;
  reg [1:0] busy_reg;
  reg       open_reg;
  reg       next_ctx_reg;
  reg [1:0] check_state_reg;
  reg [7:0] check_mask_reg;
  reg [1:0] beats_reg;
  reg       load_ok_reg;

  wire      bank_idle;
  wire      penc_idle;
  wire [1:0] ctx_release;
  wire [1:0] chk_release;
  wire      chk_done;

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
    event_desc[`TAK_D_TAG] = {6'd0, hdr_tag};
    event_desc[`TAK_D_CTX] = next_ctx_reg;
    event_desc[`TAK_D_EIGHT] = hdr_eight;
    event_desc[`TAK_D_THRESHOLD] = hdr_threshold;
    event_desc[`TAK_D_REQUIRED] = hdr_required;
    event_desc[`TAK_D_DCW] = hdr_dcw;
    mask_count = 4'd0;
    for (l = 0; l < `TAK_LAYERS; l = l + 1) mask_count = mask_count + {3'd0, check_mask[l]};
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
    sm_valid      = sm_valid_in;
    sm_kind       = sm_kind_in;
    sm_lane_valid = sm_lane_valid_in;
    sm_data       = (sm_kind_in == `TAK_K_HDR) ? {{(`TAK_LAYERS * `TAK_SL_W - `TAK_DESC_W) {1'b0}}, event_desc} :
        (sm_kind_in == `TAK_K_DATA) ? hit_data : {`TAK_LAYERS * `TAK_SL_W{1'b0}};
    if (check_start) begin
      sm_valid = 1'b1;
      sm_kind  = `TAK_K_HDR;
      sm_lane_valid = 8'd0;
      sm_data  = {{(`TAK_LAYERS * `TAK_SL_W - `TAK_DESC_W) {1'b0}}, check_desc};
    end else if (check_state_reg == C_HIT) begin
      sm_valid = 1'b1;
      sm_kind  = `TAK_K_DATA;
      sm_lane_valid = check_mask_reg;
      sm_data  = check_hit_data;
    end else if (check_state_reg == C_TRL) begin
      sm_valid = 1'b1;
      sm_kind  = `TAK_K_TRL;
      sm_lane_valid = 8'd0;
      sm_data  = {`TAK_LAYERS * `TAK_SL_W{1'b0}};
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
      if (sm_hdr) beats_reg <= 2'd0;
      else if (sm_valid_in && sm_kind_in == `TAK_K_DATA) beats_reg <= beats_reg + 2'd1;
      case (check_state_reg)
        C_IDLE: if (check_start) check_state_reg <= C_HIT;
        C_HIT: check_state_reg <= C_TRL;
        C_TRL: check_state_reg <= C_WAIT;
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
      if (sm_valid_in && sm_kind_in == `TAK_K_DATA) assume (beats_reg < MAX_HIT_BEATS);
    end
    if (pat_wr_en) assume (load_ok_reg && rst_n && !sm_valid_in && !check_start && !check_busy);
  end

  // Bank and penc
  wire                        pe_valid;
  wire [     `TAK_KIND_W-1:0] pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] pe_data;
  wire                        rd_ctx;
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
      .ctx_read     (),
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

  reg [BANK_PATTERNS-1:0] fired_set_reg[0:1];
  always @(posedge clk) begin
    if (sm_valid && sm_kind == `TAK_K_HDR) fired_set_reg[sm_data[`TAK_D_CTX]] <= given_set[BANK_PATTERNS-1:0];
  end

`ifdef ABSTRACT_GROUPS
  localparam GIVEN_FIRED = 1'b1;
`else
  localparam GIVEN_FIRED = 1'b0;
`endif

  tak_bank_road_chk #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS),
      .GIVEN_FIRED  (GIVEN_FIRED)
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
      .pe_valid     (pe_valid),
      .pe_ready     (pe_ready),
      .pe_kind      (pe_kind),
      .pe_data      (pe_data),
      .ctx_release  (ctx_release),
      .chk_valid    (chk_valid),
      .chk_road     (chk_road),
      .chk_done     (chk_done),
      .chk_release  (chk_release),
      .given_fired  ({fired_set_reg[1], fired_set_reg[0]})
  );

  // The leaf proof assumes these of the bank's candidate queue
  wire group_load = u_dut.u_bank.g_bank[0].u_slice.load_reg;
  wire group_take = u_dut.u_bank.g_bank[0].u_slice.group_take[0];
  wire group_valid = u_dut.u_bank.g_bank[0].u_slice.group_valid[0];
  always @(posedge clk) begin
    if (running && group_take) assert (group_valid && !group_load);
  end

`ifdef ABSTRACT_GROUPS
  // The pattern group is a cut point, replaced by what the pattern and leaf proofs show of it:
  // from a load on, its candidate is the lowest pattern of the readout context's fired set not
  // yet taken. The fired set is free and fixed at the event's header, and the bitmap of
  // pattern p is p, so that its way through the queue and penc can be checked. That the fired
  // flops hold the matching rule's set at the load, with the tree drained and the firing rule
  // settled, is assumed, not proved.
  wire [3:0] group_index = u_dut.u_bank.g_bank[0].u_slice.group_index[3:0];
  wire [7:0] group_bitmap = u_dut.u_bank.g_bank[0].u_slice.group_bitmap[7:0];
  reg [BANK_PATTERNS-1:0] left_reg;
  reg [BANK_PATTERNS-1:0] lowest;
  reg [3:0] lowest_index;
  reg group_loaded_reg;
  integer p;

  always @* begin
    lowest = left_reg & (~left_reg + 1'b1);
    lowest_index = 4'd0;
    for (p = BANK_PATTERNS - 1; p >= 0; p = p - 1) if (left_reg[p]) lowest_index = p;
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      group_loaded_reg <= 1'b0;
    end else if (group_load) begin
      group_loaded_reg <= 1'b1;
      left_reg <= fired_set_reg[rd_ctx];
    end else if (group_take) begin
      left_reg <= left_reg & ~lowest;
    end
  end

  always @* begin
    assume (group_valid == (group_loaded_reg && left_reg != 0));
    if (group_loaded_reg && left_reg != 0)
      assume (group_index == lowest_index && group_bitmap == {4'd0, lowest_index});
  end

  // Lemmas for k-induction of the readout. We replay the PE FIFO on top of the reference's
  // readout state and require the result to meet tak_penc where it stands, and we split each
  // fired set into roads taken, roads in flight, the candidate queue and the group's rest.
  localparam ITEM_W = 1 + `TAK_KIND_W + `TAK_ROAD_ITEM_W;

  reg [1:0] desc_known_reg = 2'b00;
  always @(posedge clk) begin
    if (sm_valid && sm_kind == `TAK_K_HDR) desc_known_reg[sm_data[`TAK_D_CTX]] <= 1'b1;
  end

  // Events alive: header given and trailer not yet taken at PE, or a check under way
  wire       check_fly = check_busy;
  wire [1:0] alive = busy_reg & ~ctx_release;
  wire       pc = u_dut.u_penc.rd_ctx_reg;
  wire [1:0] pstate = u_dut.u_penc.state_reg;
  wire       reading = (pstate != 2'd0);
  wire [`TAK_DESC_W-1:0] desc_of[0:1];
  assign desc_of[0] = u_dut.u_bank.desc0_reg;
  assign desc_of[1] = u_dut.u_bank.desc1_reg;

  // Fired patterns below each address, so that the road count needs no population count
  reg [4:0] rank0[0:BANK_PATTERNS];
  reg [4:0] rank1[0:BANK_PATTERNS];
  always @* begin
    rank0[0] = 5'd0;
    rank1[0] = 5'd0;
    for (p = 0; p < BANK_PATTERNS; p = p + 1) begin
      rank0[p+1] = rank0[p] + {4'd0, fired_set_reg[0][p]};
      rank1[p+1] = rank1[p] + {4'd0, fired_set_reg[1][p]};
    end
  end

  // FIFO replay
  wire [ITEM_W-1:0] fifo_mem [0:2];
  assign fifo_mem[0] = u_dut.u_penc.u_out.mem_reg[0];
  assign fifo_mem[1] = u_dut.u_penc.u_out.mem_reg[1];
  assign fifo_mem[2] = u_dut.u_penc.u_out.mem_reg[2];
  wire [1:0] fifo_rd = u_dut.u_penc.u_out.rd_ptr_reg;
  wire [1:0] fifo_wr = u_dut.u_penc.u_out.wr_ptr_reg;
  wire [1:0] fifo_count = u_dut.u_penc.u_out.count_reg;

  reg                     replay_ok;
  reg                     replay_ctx;
  reg                     replay_open;
  reg [BANK_PATTERNS-1:0] replay_taken;
  reg                     replay_any;
  reg [3:0]               replay_last;
  reg [1:0]               replay_trls;
  reg [ITEM_W-1:0]        item;
  reg [1:0]               item_slot;
  reg [4:0]               set_count;
  integer i;
  always @* begin
    replay_ok    = 1'b1;
    replay_ctx   = u_chk.out_ctx_reg;
    replay_open  = u_chk.out_open_reg;
    replay_taken = u_chk.taken_reg;
    replay_any   = u_chk.any_road_reg;
    replay_last  = u_chk.last_road_reg[3:0];
    replay_trls  = 2'd0;
    if (replay_any && u_chk.last_road_reg[11:4] != 8'd0) replay_ok = 1'b0;
    for (i = 0; i < 3; i = i + 1) begin
      item_slot = (i == 0) ? fifo_rd : (i == 1) ? ((fifo_rd == 2'd2) ? 2'd0 : fifo_rd + 2'd1) :
          ((fifo_rd == 2'd0) ? 2'd2 : fifo_rd - 2'd1);
      item = fifo_mem[item_slot];
      if (i < fifo_count) begin
        if (item[ITEM_W-1] != replay_ctx) replay_ok = 1'b0;
        if (!alive[replay_ctx]) replay_ok = 1'b0;
        case (item[`TAK_ROAD_ITEM_W+:`TAK_KIND_W])
          `TAK_K_HDR: begin
            if (replay_open || item[`TAK_DESC_W-1:0] != u_chk.desc_reg[replay_ctx]) replay_ok = 1'b0;
            replay_open  = 1'b1;
            replay_taken = {BANK_PATTERNS{1'b0}};
            replay_any   = 1'b0;
          end
          `TAK_K_DATA: begin
            if (!replay_open || item[11:4] != 8'd0 || item[19:12] != {4'd0, item[3:0]}) replay_ok = 1'b0;
            if (!fired_set_reg[replay_ctx][item[3:0]] || replay_taken[item[3:0]]) replay_ok = 1'b0;
            if (replay_any && item[3:0] <= replay_last) replay_ok = 1'b0;
            replay_taken[item[3:0]] = 1'b1;
            replay_any  = 1'b1;
            replay_last = item[3:0];
          end
          `TAK_K_TRL: begin
            set_count = replay_ctx ? rank1[BANK_PATTERNS] : rank0[BANK_PATTERNS];
            if (!replay_open || replay_taken != fired_set_reg[replay_ctx] ||
                item[`TAK_T_ROADS_FIRED] != {8'd0, set_count}) replay_ok = 1'b0;
            replay_open = 1'b0;
            replay_ctx  = !replay_ctx;
            replay_trls = replay_trls + 2'd1;
          end
          default: replay_ok = 1'b0;
        endcase
      end
    end
  end

  // Roads of the context tak_penc reads: taken or in flight, queued, and left in the group
  wire [BANK_PATTERNS-1:0] head_set = u_dut.u_bank.g_bank[0].u_slice.head_valid_reg ?
      (16'd1 << u_dut.u_bank.g_bank[0].u_slice.head_index_reg) : 16'd0;
  wire [BANK_PATTERNS-1:0] tail_set = u_dut.u_bank.g_bank[0].u_slice.tail_valid_reg ?
      (16'd1 << u_dut.u_bank.g_bank[0].u_slice.tail_index_reg) : 16'd0;
  wire head_valid = u_dut.u_bank.g_bank[0].u_slice.head_valid_reg;
  wire tail_valid = u_dut.u_bank.g_bank[0].u_slice.tail_valid_reg;
  wire [3:0] head_index = u_dut.u_bank.g_bank[0].u_slice.head_index_reg;
  wire [3:0] tail_index = u_dut.u_bank.g_bank[0].u_slice.tail_index_reg;
  wire [BANK_PATTERNS-1:0] left_set = group_loaded_reg ? left_reg : 16'd0;
  wire chk_pending = u_dut.u_penc.chk_valid_reg;
  wire [BANK_PATTERNS-1:0] pending_set = chk_pending ? (16'd1 << u_dut.u_penc.chk_road_reg[3:0]) : 16'd0;
  wire [BANK_PATTERNS-1:0] done_set = check_fly ? (u_chk.taken_reg | pending_set) : replay_taken;
  wire done_any = check_fly ? (u_chk.any_road_reg || chk_pending) : replay_any;
  wire [3:0] done_last = (check_fly && chk_pending) ? u_dut.u_penc.chk_road_reg[3:0] :
      check_fly ? u_chk.last_road_reg[3:0] : replay_last;
  wire [BANK_PATTERNS-1:0] read_set = fired_set_reg[pc];
  reg [BANK_PATTERNS-1:0] above_head;
  reg [BANK_PATTERNS-1:0] above_tail;
  reg [BANK_PATTERNS-1:0] above_last;
  reg [BANK_PATTERNS-1:0] above_record;
  reg [BANK_PATTERNS-1:0] below_pending;
  reg [BANK_PATTERNS-1:0] below_head;
  always @* begin
    for (p = 0; p < BANK_PATTERNS; p = p + 1) begin
      above_head[p] = (p > head_index);
      above_tail[p] = (p > tail_index);
      above_last[p] = (p > done_last);
      above_record[p] = (p > u_chk.last_road_reg[3:0]);
      below_pending[p] = (p < u_dut.u_penc.chk_road_reg[3:0]);
      below_head[p] = (p < head_index);
    end
  end

  wire [2:0] end_at = {
    u_dut.u_bank.group_end_reg, u_dut.u_bank.bank_end_reg, u_dut.u_bank.top_end_reg
  };
  wire [2:0] end_ctx = {
    u_dut.u_bank.group_end_ctx_reg, u_dut.u_bank.bank_end_ctx_reg, u_dut.u_bank.top_ctx_reg
  };
  // A context tak_penc has not yet finished: its trailer is neither pushed nor taken
  wire [1:0] unread = {pc ? (replay_trls != 2'd2) : (replay_trls == 2'd0),
                       pc ? (replay_trls == 2'd0) : (replay_trls != 2'd2)};
  wire fill_first = (pstate == 2'd3) && (u_dut.u_penc.fill_reg == 2'd0);

  // Descriptors are kept through a reset and a flush
  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1)
      if (desc_known_reg[i]) assert (desc_of[i] == u_chk.desc_reg[i] && desc_of[i][`TAK_D_CTX] == i);
  end

  always @(posedge clk) begin
    if (running) begin
      // PE FIFO
      assert (fifo_rd != 2'd3);
      assert ({1'b0, fifo_wr} == (({1'b0, fifo_rd} + {1'b0, fifo_count}) % 3'd3));

      // Context records and descriptors
      for (i = 0; i < 2; i = i + 1) begin
        if (alive[i]) assert (desc_known_reg[i] && !desc_of[i][`TAK_D_CHECK]);
        if (u_dut.u_bank.ctx_done_reg[i]) assert ((alive[i] || (check_fly && next_ctx_reg == i)) && unread[i]);
        if (end_at[0] && end_ctx[0] == i || end_at[1] && end_ctx[1] == i || end_at[2] && end_ctx[2] == i)
          assert (unread[i]);
        assert (u_dut.u_bank.ctx_busy_reg[i] == (busy_reg[i] || (check_fly && next_ctx_reg == i)));
      end
      if (check_fly) assert (desc_known_reg[next_ctx_reg] && desc_of[next_ctx_reg][`TAK_D_CHECK]);
      assert (u_chk.release_due_reg == ctx_release);
      assert (ctx_release != 2'b11);
      for (i = 0; i < 2; i = i + 1) if (ctx_release[i]) assert (busy_reg[i]);

      // Event order
      if (alive[next_ctx_reg]) assert (alive[!next_ctx_reg]);
      if (alive == {!next_ctx_reg, next_ctx_reg}) assert (u_chk.out_ctx_reg == !next_ctx_reg);
      else assert (u_chk.out_ctx_reg == next_ctx_reg);
      if (open_reg) assert (alive[!next_ctx_reg] && !check_fly);
      if (check_fly) assert (busy_reg == 2'b00 && !open_reg);
      assert (u_chk.check_open_reg == check_fly);
      if (check_fly) assert (u_chk.check_ctx_reg == next_ctx_reg);

      // Reference's readout record
      if (!u_chk.any_road_reg) assert (u_chk.taken_reg == 16'd0);
      if (u_chk.any_road_reg) assert (u_chk.last_road_reg[11:4] == 8'd0 &&
          u_chk.taken_reg[u_chk.last_road_reg[3:0]] && (u_chk.taken_reg & above_record) == 16'd0);

      // Replay of the FIFO meets tak_penc
      assert (replay_ok);
      if (check_fly) begin
        assert (fifo_count == 2'd0 && !u_chk.out_open_reg && pc == next_ctx_reg);
      end else begin
        assert (replay_ctx == pc && replay_open == reading);
        assert (!chk_pending && u_dut.u_penc.chk_release_reg == 2'b00);
      end
      if (reading && !check_fly) assert (alive[pc] && u_dut.u_bank.ctx_done_reg[pc]);
      if (reading && check_fly) assert (check_state_reg == C_WAIT && u_dut.u_bank.ctx_done_reg[pc]);
      if (u_dut.u_penc.chk_release_reg != 2'b00)
        assert (check_fly && check_state_reg == C_WAIT && !reading && !u_dut.u_bank.ctx_done_reg[pc] &&
                u_dut.u_penc.chk_release_reg == {pc, !pc} && !chk_pending && u_chk.taken_reg == read_set);
      if (chk_pending) assert (check_fly && pstate == 2'd2 && u_dut.u_penc.chk_road_reg[11:4] == 8'd0 &&
          (u_chk.taken_reg & ~below_pending) == 16'd0);
      if (check_fly && check_state_reg != C_WAIT)
        assert (!reading && u_dut.u_bank.ctx_done_reg == 2'b00);

      // Trailers on their way through the tree
      if (u_dut.u_bank.top_end_reg) assert (!u_dut.u_bank.ctx_done_reg[u_dut.u_bank.top_ctx_reg] &&
          (alive[u_dut.u_bank.top_ctx_reg] ? !(open_reg && u_dut.u_bank.top_ctx_reg == !next_ctx_reg) :
           (check_fly && check_state_reg == C_WAIT && u_dut.u_bank.top_ctx_reg == next_ctx_reg)));
      if (u_dut.u_bank.bank_end_reg) assert (!u_dut.u_bank.ctx_done_reg[u_dut.u_bank.bank_end_ctx_reg] &&
          (alive[u_dut.u_bank.bank_end_ctx_reg] ? !(open_reg && u_dut.u_bank.bank_end_ctx_reg == !next_ctx_reg) :
           (check_fly && check_state_reg == C_WAIT && u_dut.u_bank.bank_end_ctx_reg == next_ctx_reg)));
      if (u_dut.u_bank.group_end_reg) assert (!u_dut.u_bank.ctx_done_reg[u_dut.u_bank.group_end_ctx_reg] &&
          (alive[u_dut.u_bank.group_end_ctx_reg] ? !(open_reg && u_dut.u_bank.group_end_ctx_reg == !next_ctx_reg) :
           (check_fly && check_state_reg == C_WAIT && u_dut.u_bank.group_end_ctx_reg == next_ctx_reg)));
      if (check_fly && end_at != 3'b000) assert (!reading && u_dut.u_penc.chk_release_reg == 2'b00);
      if (u_dut.u_bank.top_end_reg && u_dut.u_bank.bank_end_reg) assert (u_dut.u_bank.top_ctx_reg != u_dut.u_bank.bank_end_ctx_reg);
      if (u_dut.u_bank.top_end_reg && u_dut.u_bank.group_end_reg) assert (u_dut.u_bank.top_ctx_reg != u_dut.u_bank.group_end_ctx_reg);
      if (u_dut.u_bank.bank_end_reg && u_dut.u_bank.group_end_reg) assert (u_dut.u_bank.bank_end_ctx_reg != u_dut.u_bank.group_end_ctx_reg);
      if (u_dut.u_bank.top_end_reg && reading) assert (u_dut.u_bank.top_ctx_reg != pc);
      if (u_dut.u_bank.bank_end_reg && reading) assert (u_dut.u_bank.bank_end_ctx_reg != pc);
      if (u_dut.u_bank.group_end_reg && reading) assert (u_dut.u_bank.group_end_ctx_reg != pc);
      if (open_reg && reading) assert (pc == next_ctx_reg);
      if (open_reg) assert (!u_dut.u_bank.ctx_done_reg[!next_ctx_reg] && unread[!next_ctx_reg]);
      if (open_reg && end_at[0]) assert (end_ctx[0] == next_ctx_reg);
      if (open_reg && end_at[1]) assert (end_ctx[1] == next_ctx_reg);
      if (open_reg && end_at[2]) assert (end_ctx[2] == next_ctx_reg);
      if (open_reg) assert (u_dut.u_bank.load_ctx_reg == !next_ctx_reg);
      if (check_fly) assert (u_dut.u_bank.load_ctx_reg == next_ctx_reg);

      // Sequencer and candidate queue
      assert (u_dut.u_penc.fill_reg == 2'd0 || (pstate == 2'd3 && u_dut.u_penc.fill_reg == 2'd1) ||
              (pstate == 2'd2 && u_dut.u_penc.fill_reg == 2'd2));
      assert (group_load == fill_first);
      if (tail_valid) assert (head_valid);
      if (head_valid) assert (u_dut.u_bank.g_bank[0].u_slice.head_bitmap_reg == {4'd0, head_index});
      if (tail_valid) assert (u_dut.u_bank.g_bank[0].u_slice.tail_bitmap_reg == {4'd0, tail_index});
      if (head_valid && tail_valid) assert (head_index < tail_index);
      if (pstate == 2'd0) begin
        assert (!head_valid && left_set == 16'd0);
        if (check_fly && u_dut.u_penc.chk_release_reg == 2'b00)
          assert (done_set == 16'd0 && !done_any);
      end else if (pstate == 2'd1 || fill_first) begin
        assert (!head_valid && left_set == 16'd0 && done_set == 16'd0 && !done_any);
      end else begin
        assert (group_loaded_reg);
        assert ((done_set | head_set | tail_set | left_set) == read_set);
        assert ((done_set & (head_set | tail_set | left_set)) == 16'd0);
        assert ((head_set & (tail_set | left_set)) == 16'd0 && (tail_set & left_set) == 16'd0);
        if (head_valid) assert ((left_set & ~above_head) == 16'd0);
        if (tail_valid) assert ((left_set & ~above_tail) == 16'd0);
        if (left_set != 16'd0 && pstate == 2'd2) assert (head_valid);
        if (done_any && head_valid) assert (head_index > done_last);
        if (done_any) assert ((done_set & above_last) == 16'd0);
        if (pstate == 2'd3) assert (!head_valid && done_set == 16'd0 && !done_any);
      end
      if (pstate != 2'd2) assert (u_dut.u_penc.count_reg == 13'd0);
      if (pstate == 2'd2 && head_valid) assert (done_set == (read_set & below_head));
      if (pstate == 2'd2 && !head_valid) assert (done_set == read_set);
      if (pstate == 2'd2 && head_valid && !check_fly)
        assert (u_dut.u_penc.count_reg == {8'd0, pc ? rank1[head_index] : rank0[head_index]});
      if (pstate == 2'd2 && !head_valid && !check_fly)
        assert (u_dut.u_penc.count_reg == {8'd0, pc ? rank1[BANK_PATTERNS] : rank0[BANK_PATTERNS]});

    end
  end
`endif

  // Scenes the proof must reach: full readouts of context 0, context 1 and context 0 again
  // while the other context loads, a check with roads, and readouts after a flush and a reset
  reg [1:0] full_reads_reg;
  reg [1:0] road_reads_reg;
  reg       flushed_reg;
  reg       was_reset_reg;
  wire trl_take = pe_valid && pe_ready && (pe_kind == `TAK_K_TRL);
  wire full_read = trl_take && (pe_data[`TAK_T_ROADS_FIRED] == BANK_PATTERNS);
  wire road_read = trl_take && u_chk.any_road_reg;

  // Readouts with roads, of any size
  always @(posedge clk) begin
    if (!running) begin
      road_reads_reg <= 2'd0;
    end else if (road_read && road_reads_reg != 2'd3) begin
      road_reads_reg <= road_reads_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reads_reg <= 2'd0;
      flushed_reg    <= 1'b0;
      was_reset_reg  <= !first_reg;
    end else if (dp_flush) begin
      full_reads_reg <= 2'd0;
      flushed_reg    <= 1'b1;
    end else if (full_read && full_reads_reg != 2'd3) begin
      full_reads_reg <= full_reads_reg + 2'd1;
    end
  end

`ifdef QUIET_SCENES
  // The swap scenes are searched without resets, flushes, checks, pattern writes or PE stalls
  // after the first cycle, which keeps the search short
  always @* begin
    if (!first_reg) assume (rst_n && !dp_flush && pe_ready && !check_go && !pat_wr_en);
  end
`endif

  // Context 1 read out while context 0 loads again, then context 0 read out a second time
  always @(posedge clk) begin
    if (running) begin
      cover (trl_take && u_chk.any_road_reg && u_chk.out_ctx_reg);
      cover (road_read && road_reads_reg == 2'd1 && u_chk.out_ctx_reg && open_reg);
`ifndef QUIET_SCENES
      cover (chk_done && u_chk.any_road_reg);
`endif
`ifndef ABSTRACT_GROUPS
      cover (road_read && road_reads_reg == 2'd2 && !u_chk.out_ctx_reg);
      cover (full_read && full_reads_reg == 2'd1 && open_reg);
      cover (full_read && full_reads_reg == 2'd2);
      cover (trl_take && u_chk.any_road_reg && flushed_reg);
      cover (trl_take && u_chk.any_road_reg && was_reset_reg);
`elsif QUIET_SCENES
      cover (road_read && road_reads_reg == 2'd2 && !u_chk.out_ctx_reg);
`endif
    end
  end


`ifdef FORMAL
  always @* begin
    if (!first_reg) copy_bank : assert (dp_flush == u_dut.u_bank.dp_flush_reg);
  end
`endif

endmodule
