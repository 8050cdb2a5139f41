// Bank and penc of one build, driven and checked against a pattern-match model
`include "tak_defs.vh"

module tb_tak_bank_env #(
    parameter int NUM_BANKS     = 1,
    parameter int BANK_PATTERNS = 512
) (
    input logic clk,
    input logic enable
);

  localparam int ADDR_W = $clog2(BANK_PATTERNS);
  localparam int ADDRESSES = 4096;
  localparam int POOL = 24;
  localparam int LONG_READOUT = (NUM_BANKS * BANK_PATTERNS >= 64) ? 32 : 8;

  typedef struct packed {
    logic [1:0]   kind;
    logic [163:0] data;
  } item_t;

  // DUT
  logic                                rst_n = 1'b0;
  logic                                dp_flush_next = 1'b0;
  logic                                sm_valid = 1'b0;
  logic [             `TAK_KIND_W-1:0] sm_kind = '0;
  logic [             `TAK_LAYERS-1:0] sm_lane_valid = '0;
  logic [   `TAK_LAYERS*`TAK_SL_W-1:0] sm_data = '0;
  logic                                pat_wr_en = 1'b0;
  logic [             `TAK_ROAD_W-1:0] pat_wr_addr = '0;
  logic [          `TAK_PATTERN_W-1:0] pat_wr_data = '0;
  logic                                pe_valid;
  logic                                pe_ready = 1'b0;
  logic [             `TAK_KIND_W-1:0] pe_kind;
  logic [        `TAK_ROAD_ITEM_W-1:0] pe_data;
  logic [                         1:0] ctx_release;
  logic                                bank_idle;
  logic                                penc_idle;
  logic [                         1:0] ctx_done;
  logic                                fire_valid;
  logic [           2*`TAK_DESC_W-1:0] ctx_desc;
  logic [            2*`TAK_TRL_W-1:0] ctx_trl;
  logic                                rd_ctx;
  logic [                         1:0] ctx_read;
  logic [               NUM_BANKS-1:0] cand_valid;
  logic [        NUM_BANKS*ADDR_W-1:0] cand_index;
  logic [ NUM_BANKS*`TAK_BITMAP_W-1:0] cand_bitmap;
  logic                                leaf_load;
  logic [               NUM_BANKS-1:0] leaf_take;
  logic                                chk_valid;
  logic [             `TAK_ROAD_W-1:0] chk_road;
  logic                                chk_done;
  logic [                         1:0] chk_release;

  // A check-pattern context is freed by its own release, as in tak_top
  wire  [                         1:0] bank_release = ctx_release | chk_release;

  tak_bank #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_clear(1'b0),
      .idle          (bank_idle),
      .sm_valid      (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .ctx_done     (ctx_done),
      .fire_valid   (fire_valid),
      .ctx_desc     (ctx_desc),
      .ctx_trl      (ctx_trl),
      .rd_ctx       (rd_ctx),
      .ctx_read     (ctx_read),
      .ctx_release  (bank_release),
      .cand_valid   (cand_valid),
      .cand_index   (cand_index),
      .cand_bitmap  (cand_bitmap),
      .leaf_load    (leaf_load),
      .leaf_take    (leaf_take)
  );

  tak_penc #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_penc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next (dp_flush_next),
      .selftest_busy (1'b0),
      .selftest_clear(1'b0),
      .idle          (penc_idle),
      .ctx_done   (ctx_done),
      .fire_valid (fire_valid),
      .ctx_desc   (ctx_desc),
      .ctx_trl    (ctx_trl),
      .rd_ctx     (rd_ctx),
      .ctx_read   (ctx_read),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .leaf_load  (leaf_load),
      .leaf_take  (leaf_take),
      .pe_valid   (pe_valid),
      .pe_ready   (pe_ready),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .ctx_release(ctx_release),
      .chk_valid  (chk_valid),
      .chk_road   (chk_road),
      .chk_done   (chk_done),
      .chk_release(chk_release)
  );

  // Road reference of the formal proof, run here at the small sizes
  generate
    if (NUM_BANKS * BANK_PATTERNS <= 64) begin : g_ref
      tak_bank_road_chk #(
          .NUM_BANKS    (NUM_BANKS),
          .BANK_PATTERNS(BANK_PATTERNS)
      ) u_ref (
          .clk          (clk),
          .rst_n        (rst_n),
          .dp_flush     (dp_flush_copy),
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
          .given_fired  ('0)
      );
    end
  endgenerate

  // Reference state
  logic [`TAK_PATTERN_W-1:0] pattern[ADDRESSES];
  logic [`TAK_SS_W-1:0] pool[`TAK_LAYERS][POOL];
  item_t expected[$];
  int expected_roads[$];
  logic [1:0] ctx_free;
  int event_count;
  int errors;
  longint cycle;

  // Test knobs
  int ready_percent;
  int gap_percent;
  int thr_low;
  int events_per_batch;
  int pool_used;
  int rounds;
  longint max_cycles;

  // Measurements
  longint long_roads[2];
  longint long_ready_cycles[2];
  longint all_roads;
  int phase_full_ready;
  longint events_checked;
  longint events_total;
  longint overlap_cycles;
  longint roads_checked;

  function automatic bit in_build(int addr);
    int bank = addr / 512;
    int index = addr % 512;
    return (bank < NUM_BANKS) && (index < BANK_PATTERNS);
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic logic [`TAK_LWORD_W-1:0] random_word(int layer);
    logic [`TAK_LWORD_W-1:0] w;
    w[15:0]  = chance(90) ? pool[layer][$urandom%pool_used] : 16'($urandom);
    w[17:16] = chance(50) ? 2'd0 : 2'($urandom);
    return w;
  endfunction

  function automatic logic [`TAK_PATTERN_W-1:0] random_pattern();
    logic [`TAK_PATTERN_W-1:0] p;
    if (chance(8)) return '0;
    for (int l = 0; l < `TAK_LAYERS; l++) p[l*18+:18] = random_word(l);
    // Zero apart from one don't-care bit still counts as loaded
    if (chance(3)) begin
      p = '0;
      p[rand_range(0, 7)*18+16] = 1'b1;
    end
    return p;
  endfunction

  // Ternary match of one layer word against a hit superstrip
  function automatic bit word_match(logic [17:0] w, logic [15:0] ss, int dcw);
    logic [15:0] m;
    int width = (dcw > 2) ? 2 : dcw;
    m = 16'(w[17:16] & 2'((1 << width) - 1));
    return ((ss ^ w[15:0]) & ~m) == 16'd0;
  endfunction

  task automatic write_pattern(int addr, logic [`TAK_PATTERN_W-1:0] data);
    pat_wr_en   = 1'b1;
    pat_wr_addr = 12'(addr);
    pat_wr_data = data;
    if (in_build(addr)) pattern[addr] = data;
    @(negedge clk);
    pat_wr_en = 1'b0;
  endtask

  task automatic load_all_patterns();
    for (int a = 0; a < ADDRESSES; a++) begin
      if (in_build(a)) write_pattern(a, random_pattern());
    end
  endtask

  // Writes into address holes must change nothing
  task automatic write_holes(int count);
    if (NUM_BANKS * BANK_PATTERNS == ADDRESSES) return;
    for (int i = 0; i < count; i++) begin
      int a;
      do a = rand_range(0, ADDRESSES - 1); while (in_build(a));
      write_pattern(a, random_pattern());
    end
  endtask

  task automatic rewrite_patterns(int count);
    for (int i = 0; i < count; i++) begin
      int a = rand_range(0, ADDRESSES - 1);
      if (!in_build(a)) begin
        // Hole writes must never create a road
        if (chance(30)) write_pattern(a, random_pattern());
        continue;
      end
      write_pattern(a, chance(25) ? '0 : random_pattern());
    end
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 4) begin
      @(negedge clk);
      if (bank_idle && penc_idle && expected.size() == 0 && ctx_free == 2'b11 && !check_open) quiet++;
      else quiet = 0;
    end
  endtask

  // One event: header, hit beats, trailer, with the expected PE items queued first
  task automatic send_event(int roads_bias);
    logic [`TAK_DESC_W-1:0] desc;
    logic [`TAK_TRL_W-1:0] trl;
    logic [`TAK_TRL_W-1:0] trl_out;
    logic [15:0] hits[`TAK_LAYERS][$];
    logic [7:0] active;
    logic [7:0] required;
    int threshold;
    int dcw[`TAK_LAYERS];
    int ctx = event_count % 2;
    int roads = 0;
    bit eight;
    int n;

    eight = chance(70);
    active = eight ? 8'hFF : 8'h3F;
    threshold = roads_bias ? rand_range(0, 3) : (chance(10) ? rand_range(9, 15) : rand_range(0, 8));
    required = chance(50) ? 8'h00 : (8'($urandom) & 8'($urandom) & 8'($urandom));
    for (int l = 0; l < `TAK_LAYERS; l++) dcw[l] = chance(40) ? 0 : rand_range(1, 3);

    desc = {$urandom, $urandom};
    desc[`TAK_D_TAG] = 8'(event_count);
    desc[`TAK_D_CTX] = 1'(ctx);
    desc[`TAK_D_CHECK] = 1'b0;
    desc[`TAK_D_EIGHT] = eight;
    desc[`TAK_D_THRESHOLD] = 4'(threshold);
    desc[`TAK_D_REQUIRED] = required;
    for (int l = 0; l < `TAK_LAYERS; l++) desc[`TAK_D_DCW][2*l+:2] = 2'(dcw[l]);
    trl = {$urandom, $urandom, $urandom, $urandom, $urandom};

    // Hits: pool values, planted pattern words with don't-care bits varied, repeats
    for (int l = 0; l < `TAK_LAYERS; l++) begin
      n = chance(10) ? 0 : rand_range(0, roads_bias ? 14 : 8);
      if (!active[l] && !chance(30)) n = 0;
      for (int i = 0; i < n; i++) begin
        if (i > 0 && chance(10)) hits[l].push_back(hits[l][$urandom%hits[l].size()]);
        else if (chance(85))
          hits[l].push_back(pool[l][$urandom%POOL] ^ (chance(30) ? 16'($urandom % 4) : 16'd0));
        else hits[l].push_back(16'($urandom));
      end
    end
    n = rand_range(0, 8);
    for (int k = 0; k < n; k++) begin
      int a = rand_range(0, NUM_BANKS - 1) * 512 + rand_range(0, BANK_PATTERNS - 1);
      if (pattern[a] == '0) continue;
      for (int l = 0; l < `TAK_LAYERS; l++) begin
        logic [17:0] w = pattern[a][l*18+:18];
        logic [15:0] h = w[15:0] ^ (16'($urandom) & 16'h3 & {14'd0, w[17:16]});
        if (chance(75)) hits[l].insert($urandom % (hits[l].size() + 1), h);
      end
    end

    // Expected roads in ascending address
    expected.push_back('{kind: `TAK_K_HDR, data: {100'd0, desc}});
    for (int a = 0; a < ADDRESSES; a++) begin
      logic [7:0] matched = '0;
      int count = 0;
      if (!in_build(a) || pattern[a] == '0) continue;
      for (int l = 0; l < `TAK_LAYERS; l++) begin
        if (!active[l]) continue;
        foreach (hits[l][i]) begin
          if (word_match(pattern[a][l*18+:18], hits[l][i], dcw[l])) matched[l] = 1'b1;
        end
        count += int'(matched[l]);
      end
      if (count >= ((threshold == 0) ? 1 : threshold) && ((required & active & ~matched) == 0)) begin
        expected.push_back('{kind: `TAK_K_DATA, data: {144'd0, matched, 12'(a)}});
        roads++;
      end
    end
    trl_out = trl;
    trl_out[`TAK_T_ROADS_FIRED] = 13'(roads);
    expected.push_back('{kind: `TAK_K_TRL, data: {20'd0, trl_out}});
    expected_roads.push_back(roads);
    all_roads += roads;

    // Context gate of the ingress
    while (!ctx_free[ctx]) @(negedge clk);
    ctx_free[ctx] = 1'b0;

    sm_valid = 1'b1;
    sm_kind = `TAK_K_HDR;
    sm_data = {192'd0, desc};
    sm_lane_valid = '0;
    @(negedge clk);
    forever begin
      logic [7:0] lanes = '0;
      logic [255:0] data = {8{$urandom}};
      bit left = 0;
      for (int l = 0; l < `TAK_LAYERS; l++) left |= (hits[l].size() != 0);
      if (!left) break;
      if (chance(gap_percent)) begin
        sm_valid = 1'b0;
        @(negedge clk);
        continue;
      end
      for (int l = 0; l < `TAK_LAYERS; l++) begin
        if (hits[l].size() != 0 && chance(70)) begin
          lanes[l] = 1'b1;
          data[32*l+16+:16] = hits[l].pop_front();
        end
      end
      sm_valid = 1'b1;
      sm_kind = `TAK_K_DATA;
      sm_lane_valid = lanes;
      sm_data = data;
      @(negedge clk);
    end
    sm_valid = 1'b1;
    sm_kind = `TAK_K_TRL;
    sm_lane_valid = '0;
    sm_data = {112'd0, trl};
    @(negedge clk);
    sm_valid = 1'b0;
    event_count++;
    if (chance(gap_percent)) repeat (rand_range(1, 20)) @(negedge clk);
  endtask

  // Check-pattern reference
  logic [`TAK_ROAD_W-1:0] check_expected[$];
  bit check_open;
  bit check_ctx;
  longint checks_total;
  longint check_roads;

  // Flush or reset cuts, timed by the monitor at a chosen point of the readout
  localparam int AT_NONE = 0;
  localparam int AT_ROAD = 1;
  localparam int AT_TRAILER = 2;
  localparam int AT_CHECK_ROAD = 3;
  localparam int AT_CHECK_END = 4;
  localparam int AT_LOAD = 5;
  localparam int CUT_POINTS = 6;
  int cut_at = AT_NONE;
  bit cut_reset;
  bit cut_fired;
  int cuts_done[CUT_POINTS];

  // PE monitor and release check
  int road_count_event;
  longint ready_since_first;
  longint ready_at_last_road;
  logic [1:0] release_expected;
  logic [1:0] trl_ctx_q[$];

  // The bank and penc register the flush from dp_flush_next, so a flush set at one negedge
  // applies at the second edge after it. dp_flush is the value applied at the edge just passed.
  logic dp_flush_copy = 1'b0;
  logic dp_flush = 1'b0;

  always @(posedge clk) begin
    dp_flush_copy <= rst_n && dp_flush_next;
    dp_flush <= dp_flush_copy;
  end

  // The tasks drive rst_n and dp_flush_next with nonblocking writes, so this block sees at every
  // negedge the values of the posedge just passed, whatever the order of the processes.
  always @(negedge clk) begin
    if (enable) begin
      cycle++;
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles exceeded", max_cycles);
    end
    if (enable && rst_n && !dp_flush) begin
      // Release exactly one cycle after the trailer is accepted
      if (ctx_release !== release_expected) begin
        $error("ctx_release %b, expected %b", ctx_release, release_expected);
        errors++;
      end
      ctx_free |= ctx_release;
      release_expected = 2'b00;

      // Check roads in ascending order, then one release of the check's context
      if (chk_valid) begin
        if (!check_open || check_expected.size() == 0) begin
          $error("check road %0d outside a check or beyond its fired set", chk_road);
          errors++;
        end else begin
          logic [`TAK_ROAD_W-1:0] road;
          road = check_expected.pop_front();
          if (chk_road !== road) begin
            $error("check road %0d, expected %0d", chk_road, road);
            errors++;
          end
          check_roads++;
        end
      end
      if (chk_done || chk_release != 2'b00) begin
        if (!check_open || !chk_done || chk_release !== (check_ctx ? 2'b10 : 2'b01)) begin
          $error("check done %b with release %b, check %s in context %0d", chk_done, chk_release,
                 check_open ? "open" : "closed", check_ctx);
          errors++;
        end else if (check_expected.size() != 0) begin
          $error("check done with %0d fired roads not sent, the first %0d", check_expected.size(),
                 check_expected[0]);
          errors++;
        end
        ctx_free |= chk_release;
        check_open = 0;
        check_expected.delete();
        checks_total++;
      end

      pe_ready = phase_full_ready ? 1'b1 : chance(ready_percent);
      if (cut_at == AT_TRAILER && pe_valid && pe_kind == `TAK_K_TRL) pe_ready = 1'b1;
      if (road_count_event > 0 && pe_ready) ready_since_first++;
      if (pe_valid && pe_ready) begin
        item_t got;
        item_t want;
        got = '{kind: pe_kind, data: pe_data};
        if (expected.size() == 0) begin
          $error("unexpected PE item kind %0d data %h", pe_kind, pe_data);
          errors++;
        end else begin
          want = expected.pop_front();
          if (got !== want) begin
            $error("event %0d: PE item kind %0d data %h, expected kind %0d data %h",
                   events_checked, got.kind, got.data, want.kind, want.data);
            errors++;
          end
        end
        if (pe_kind == `TAK_K_DATA) begin
          // A road leaving while the next event is loading
          if (sm_valid) overlap_cycles++;
          if (road_count_event == 0) ready_since_first = 1;
          road_count_event++;
          ready_at_last_road = ready_since_first;
          roads_checked++;
        end
        if (pe_kind == `TAK_K_TRL) begin
          release_expected = events_checked[0] ? 2'b10 : 2'b01;
          if (road_count_event >= LONG_READOUT) begin
            long_roads[phase_full_ready] += road_count_event;
            long_ready_cycles[phase_full_ready] += ready_at_last_road;
          end
          road_count_event = 0;
          events_checked++;
          events_total++;
          void'(expected_roads.pop_front());
        end
      end

      // Cut at the next edge, which the waiting task starts at once, and a flush at the edge after
      // it. leaf_take and ctx_read are the penc's take of a road and end of a context in that
      // edge, and both are settled here.
      if (cut_at != AT_NONE && !cut_fired) begin
        bit due;
        case (cut_at)
          AT_ROAD: due = pe_valid && pe_ready && pe_kind == `TAK_K_DATA;
          AT_TRAILER: due = pe_valid && pe_ready && pe_kind == `TAK_K_TRL;
          AT_CHECK_ROAD: due = check_open && (leaf_take != '0);
          AT_CHECK_END: due = check_open && (ctx_read != 2'b00);
          default: due = 0;
        endcase
        if (due) cut_fired = 1;
      end
    end else if (enable) begin
      // Registered at a flush or reset edge, so cleared: a handshake in that edge is void
      if (ctx_release !== 2'b00 || chk_valid !== 1'b0 || chk_done !== 1'b0 || chk_release !== 2'b00) begin
        $error("after a %s edge: ctx_release %b, chk_valid %b, chk_done %b, chk_release %b",
               rst_n ? "flush" : "reset", ctx_release, chk_valid, chk_done, chk_release);
        errors++;
      end
      pe_ready = 1'b0;
      release_expected = 2'b00;
    end else begin
      pe_ready = 1'b0;
      release_expected = 2'b00;
    end
  end

  // Everything in flight is dropped, patterns are kept through a flush and unloaded by a reset
  task automatic forget_traffic(bit reset);
    expected.delete();
    expected_roads.delete();
    check_expected.delete();
    check_open = 0;
    ctx_free = 2'b11;
    event_count = 0;
    events_checked = 0;
    road_count_event = 0;
    if (reset) for (int a = 0; a < ADDRESSES; a++) pattern[a] = '0;
  endtask

  // The cut edge follows the negedge of this call
  task automatic finish_cut(bit reset, int length);
    @(negedge clk);
    sm_valid  = 1'b0;
    pat_wr_en = 1'b0;
    if (reset) begin
      repeat (length - 1) @(negedge clk);
      rst_n <= 1'b1;
    end else begin
      // The monitor checks the edge before the flush edge in full
      dp_flush_next <= 1'b0;
      @(negedge clk);
    end
    forget_traffic(reset);
  endtask

  // Flush in the middle of traffic: everything in flight is dropped, patterns kept
  task automatic flush_now();
    @(negedge clk);
    sm_valid = 1'b0;
    dp_flush_next <= 1'b1;
    finish_cut(0, 1);
  endtask

  task automatic reset_now();
    @(negedge clk);
    sm_valid = 1'b0;
    pat_wr_en = 1'b0;
    rst_n <= 1'b0;
    finish_cut(1, 3);
  endtask

  // Check-pattern event: one beat of check words on the masked layers, in the context that the
  // next event takes, sent only while the bank is idle
  task automatic send_check();
    logic [`TAK_DESC_W-1:0] desc;
    logic [7:0] mask;
    logic [15:0] words[`TAK_LAYERS];
    logic [255:0] data;
    int ctx = event_count % 2;
    int threshold;
    int source;

    mask = chance(8) ? 8'h00 : 8'($urandom) & 8'($urandom);
    if (mask == 8'h00 && chance(50)) mask = 8'(1 << rand_range(0, 7));
    threshold = $countones(mask);
    source = rand_range(0, NUM_BANKS - 1) * 512 + rand_range(0, BANK_PATTERNS - 1);
    for (int l = 0; l < `TAK_LAYERS; l++)
      words[l] = chance(90) ? pattern[source][l*18+:16] : pool[l][$urandom%pool_used];

    // Fired set: every masked layer equal, don't-care bits not used
    for (int a = 0; a < ADDRESSES; a++) begin
      bit all = (mask != 8'h00);
      if (!in_build(a) || pattern[a] == '0) continue;
      for (int l = 0; l < `TAK_LAYERS; l++)
        if (mask[l] && pattern[a][l*18+:16] != words[l]) all = 0;
      if (all) check_expected.push_back(12'(a));
    end

    desc = {$urandom, $urandom};
    desc[`TAK_D_TAG] = 8'($urandom);
    desc[`TAK_D_CTX] = 1'(ctx);
    desc[`TAK_D_CHECK] = 1'b1;
    desc[`TAK_D_EIGHT] = 1'b1;
    desc[`TAK_D_THRESHOLD] = 4'(threshold);
    desc[`TAK_D_REQUIRED] = mask;
    desc[`TAK_D_DCW] = '0;

    while (!ctx_free[ctx]) @(negedge clk);
    ctx_free[ctx] = 1'b0;
    check_open = 1;
    check_ctx = 1'(ctx);

    sm_valid = 1'b1;
    sm_kind = `TAK_K_HDR;
    sm_lane_valid = '0;
    sm_data = {192'd0, desc};
    @(negedge clk);
    data = {8{$urandom}};
    for (int l = 0; l < `TAK_LAYERS; l++) data[32*l+16+:16] = words[l];
    sm_kind = `TAK_K_DATA;
    sm_lane_valid = mask;
    sm_data = data;
    @(negedge clk);
    sm_kind = `TAK_K_TRL;
    sm_lane_valid = '0;
    sm_data = {8{$urandom}};
    @(negedge clk);
    sm_valid = 1'b0;
  endtask

  // Events, with a check between two of them now and then
  task automatic run_mixed(int count, int roads_bias, int check_percent);
    for (int i = 0; i < count; i++) begin
      if (chance(check_percent)) begin
        wait_idle();
        send_check();
      end
      send_event(roads_bias);
    end
  endtask

  // Cut at a point of the readout, chosen by the monitor
  task automatic cut_at_point(int at, bit reset, int length);
    cut_reset = reset;
    cut_fired = 0;
    cut_at = at;
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          if (at == AT_CHECK_ROAD || at == AT_CHECK_END) begin
            wait_idle();
            send_check();
          end else begin
            send_event(1);
          end
        end
        wait_idle();
      end
      wait (cut_fired);
    join_any
    disable fork;
    cut_at = AT_NONE;
    if (cut_fired) begin
      if (reset) rst_n <= 1'b0;
      else dp_flush_next <= 1'b1;
      finish_cut(reset, length);
      cuts_done[at]++;
    end
  endtask

  // Cut at a random cycle of the SM stream, mostly inside an event or a check
  task automatic cut_in_load(bit reset, int length);
    fork
      run_mixed(4, 1, 30);
      repeat (rand_range(1, 60)) @(negedge clk);
    join_any
    disable fork;
    if (reset) rst_n <= 1'b0;
    else dp_flush_next <= 1'b1;
    finish_cut(reset, length);
    cuts_done[AT_LOAD]++;
  endtask

  // Rounds of traffic, each cut once and followed by events checked in full
  task automatic run_cuts(bit load_points, bit readout_points, int reset_percent);
    for (int round = 0; round < rounds; round++) begin
      bit reset = chance(reset_percent);
      int length = chance(50) ? 1 : rand_range(2, 4);
      int at;
      if (load_points && (!readout_points || chance(40))) at = AT_LOAD;
      else at = AT_ROAD + round % 4;
      if (at == AT_LOAD) cut_in_load(reset, length);
      else cut_at_point(at, reset, length);
      if (reset) begin
        load_all_patterns();
        write_holes(4);
      end
      run_mixed(3, round % 2, 25);
      wait_idle();
    end
  endtask

  // Traffic stopped after 50 to 400 cycles, for a cut in mid traffic
  task automatic run_batch_until_cut(int count);
    fork
      run_batch(count, 1);
      repeat (rand_range(50, 400)) @(negedge clk);
    join_any
    disable fork;
  endtask

  task automatic run_batch(int count, int roads_bias);
    for (int i = 0; i < count; i++) send_event(roads_bias);
  endtask

  initial begin
    string test;
    @(posedge clk);
    if (enable) begin
      if (!$value$plusargs("test=%s", test)) test = "base";
      if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
      if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 10;
      if (!$value$plusargs("events=%d", events_per_batch)) events_per_batch = 60;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
      if (!$value$plusargs("pool=%d", pool_used)) pool_used = POOL;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
      $display(
          "tak_bank env: %s, %0d bank(s) of %0d patterns, ready %0d%%, gaps %0d%%, %0d events per batch",
          test, NUM_BANKS, BANK_PATTERNS, ready_percent, gap_percent, events_per_batch);
      for (int l = 0; l < `TAK_LAYERS; l++)
      for (int i = 0; i < POOL; i++) pool[l][i] = 16'($urandom);
      // Superstrip 0 is a legal value, and it tells an enabled zero pattern apart
      for (int l = 0; l < `TAK_LAYERS; l++) pool[l][0] = 16'd0;
      for (int a = 0; a < ADDRESSES; a++) pattern[a] = '0;
      ctx_free = 2'b11;
      errors = 0;
      cycle = 0;
      phase_full_ready = 0;

      @(negedge clk);
      // Access in the first cycle after reset
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      // A bank in reset holds no work
      if (!bank_idle) begin
        $error("bank not idle in reset");
        errors++;
      end
      rst_n <= 1'b1;
      write_pattern(0, random_pattern());
      load_all_patterns();
      write_holes(64);

      case (test)
        "flush_load": run_cuts(1, 0, 0);
        "flush_readout": run_cuts(0, 1, 0);
        "reset_mid": run_cuts(1, 1, 100);
        "base": run_base();
        default: $fatal(1, "unknown test %s", test);
      endcase
      if (test != "base") report_cuts(test == "flush_load", test != "flush_load");

      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

  // Every cut point of the run was reached, and traffic was checked after the cuts
  task automatic report_cuts(bit load_points, bit readout_points);
    string names[CUT_POINTS] = '{"", "road", "trailer", "check road", "check end", "load"};
    $display("events checked %0d, roads %0d, checks %0d with %0d roads, cycles %0d", events_total,
             roads_checked, checks_total, check_roads, cycle);
    for (int at = AT_ROAD; at < CUT_POINTS; at++) begin
      bit used = (at == AT_LOAD) ? load_points : readout_points;
      $display("cuts at a %s: %0d", names[at], cuts_done[at]);
      if (used && cuts_done[at] == 0) begin
        $error("no cut at a %s", names[at]);
        errors++;
      end
    end
    if (checks_total == 0 || check_roads == 0 || events_total == 0) begin
      $error("too little traffic checked between the cuts");
      errors++;
    end
  endtask

  task automatic run_base();
    // Random backpressure, both contexts overlapped
    run_batch(events_per_batch, 0);
    wait_idle();

    // Full rate readout with many roads
    phase_full_ready = 1;
    rewrite_patterns(BANK_PATTERNS / 4);
    run_batch(events_per_batch / 2, 1);
    wait_idle();
    phase_full_ready = 0;

    // Flush in mid traffic, then more events on the same patterns
    run_batch_until_cut(events_per_batch / 4);
    flush_now();
    run_batch(events_per_batch / 4, 0);
    wait_idle();

    // Reset in mid traffic: the bank comes back unloaded
    run_batch_until_cut(events_per_batch / 4);
    reset_now();
    run_batch(4, 1);
    wait_idle();
    load_all_patterns();
    write_holes(16);
    rewrite_patterns(BANK_PATTERNS / 8);
    run_batch(events_per_batch, 0);
    wait_idle();

    $display("events checked %0d, roads %0d, cycles %0d", events_total, roads_checked, cycle);
    for (int p = 0; p < 2; p++) begin
      if (long_ready_cycles[p] != 0)
        $display(
            "readout rate (%s, events with %0d roads or more): %0d roads in %0d ready cycles, %.3f roads per cycle",
            p ? "pe_ready high" : "random pe_ready",
            LONG_READOUT,
            long_roads[p],
            long_ready_cycles[p],
            real'(long_roads[p]) / real'(long_ready_cycles[p])
        );
    end
    $display("roads sent while the other context was loading: %0d", overlap_cycles);
    if (overlap_cycles == 0) begin
      $error("contexts never overlapped");
      errors++;
    end
    if (long_ready_cycles[1] == 0) begin
      $error("no long readout measured at full rate");
      errors++;
    end else if (real'(long_roads[1]) / real'(long_ready_cycles[1]) < 0.95) begin
      $error("readout below 0.95 roads per cycle");
      errors++;
    end
  endtask

endmodule
