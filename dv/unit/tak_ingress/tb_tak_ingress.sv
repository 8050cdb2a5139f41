// Ingress testbench: layer sources, a downstream release model and an event model
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_ingress;

  // The scenarios and the busiest helpers carry no_inline_task, so that each becomes a C++
  // function of its own. Inlined at every call, they made the initial block one function of
  // 740,000 lines, for which gcc ran out of memory at -O0.
  // verilator lint_off IMPURE

  localparam LAYERS = `TAK_LAYERS;
  localparam real PERIOD = 2.778;

  // Flags the ingress owns
  localparam F_PARITY = 0;
  localparam F_AHEAD = 1;
  localparam F_BAD = 2;
  localparam F_BEHIND = 3;
  localparam F_TIMEOUT = 4;
  localparam F_CAP = 5;
  localparam F_UPSTREAM = 6;
  localparam F_JOIN = 7;

  logic clk = 1'b0;
  always #1.389 clk = ~clk;

  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;
  logic flush_busy_next = 1'b0;
  logic run_next = 1'b1;
  logic [15:0] timeout = 16'd1024;
  logic [LAYERS*32-1:0] s_hit_tdata = '0;
  logic [LAYERS*8-1:0] s_hit_tuser = '0;
  logic [LAYERS-1:0] s_hit_tlast = '0;
  logic [LAYERS-1:0] s_hit_tvalid = '0;
  logic [LAYERS-1:0] s_hit_tready;
  logic pend_valid = 1'b0;
  logic pend_by_tag = 1'b0;
  logic [7:0] pend_tag = '0;
  logic [31:0] pend_mode0 = '0;
  logic [31:0] pend_mode1 = '0;
  logic [7:0] pend_gen = '0;
  logic pend_taken;
  logic [31:0] act_mode0;
  logic [31:0] act_mode1;
  logic [7:0] act_gen;
  logic [7:0] expected_tag;
  logic bank_held = 1'b0;
  logic [`TAK_CH_W-1:0] chain_setting = '0;
  logic [1:0] ctx_release = '0;
  logic [1:0] page_release = '0;
  logic [3:0] idle_drops;
  logic ig_valid;
  logic [1:0] ig_kind;
  logic [LAYERS-1:0] ig_lane_valid;
  logic [LAYERS*24-1:0] ig_data;
  logic idle;

  tak_ingress dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .timeout      (timeout),
      .s_hit_tdata  (s_hit_tdata),
      .s_hit_tuser  (s_hit_tuser),
      .s_hit_tlast  (s_hit_tlast),
      .s_hit_tvalid (s_hit_tvalid),
      .s_hit_tready (s_hit_tready),
      .pend_valid   (pend_valid),
      .pend_by_tag  (pend_by_tag),
      .pend_tag     (pend_tag),
      .pend_mode0   (pend_mode0),
      .pend_mode1   (pend_mode1),
      .pend_gen     (pend_gen),
      .pend_taken   (pend_taken),
      .act_mode0    (act_mode0),
      .act_mode1    (act_mode1),
      .act_gen      (act_gen),
      .expected_tag (expected_tag),
      .chain_setting(chain_setting),
      .ctx_release  (ctx_release),
      .page_release (page_release),
      .idle_drops   (idle_drops),
      .bank_held    (bank_held),
      .ig_valid     (ig_valid),
      .ig_kind      (ig_kind),
      .ig_lane_valid(ig_lane_valid),
      .ig_data      (ig_data),
      .idle         (idle)
  );

  function automatic int now();
    return int'($floor(($realtime + 0.5) / PERIOD));
  endfunction

  // The ingress registers run and the flush from their next values, so they are driven a cycle
  // ahead of the cycle they take effect in, and the checks use copies registered here
  logic dp_flush = 1'b0;
  logic flush_busy = 1'b0;

  always @(posedge clk) begin
    dp_flush   <= rst_n && dp_flush_next;
    flush_busy <= rst_n && flush_busy_next;
  end

  int errors = 0;
  int max_cycles;

  always @(posedge clk) begin
    if (now() > max_cycles) $fatal(1, "watchdog: cycle budget of %0d exceeded", max_cycles);
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", now(), message);
  endfunction

  // ---------------------------------------------------------------------------
  // Events and the model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] data;
    logic [7:0]  tag;
    bit          last;
    int          pause;
  } word_t;

  class Event;
    int           idx;
    bit    [ 7:0] tag;
    bit    [31:0] mode0;
    bit    [31:0] mode1;
    word_t        words         [LAYERS][$];
    logic  [23:0] hits          [LAYERS][$];
    bit    [ 7:0] flags;
    int           dropped;
    bit    [ 7:0] loose_flags;
    bit           loose_dropped;
    bit    [ 7:0] prefix;
    bit           optional;
    bit           loose_hits;
    bit    [ 7:0] stop_finished;
  endclass

  Event expected[int];

  function automatic logic [31:0] hit_word(logic [15:0] coord, logic [7:0] module_id, bit bad);
    logic [31:0] d;
    d = {1'b0, 7'($urandom()), module_id, coord};
    d[31] = ^d[30:0] ^ bad;
    return d;
  endfunction

  function automatic logic [31:0] end_word(logic [7:0] upflags, bit bad);
    logic [31:0] d;
    d = {1'b0, 23'($urandom()), upflags};
    d[31] = ^d[30:0] ^ bad;
    return d;
  endfunction

  function automatic Event make_event(int idx, bit [7:0] tag, bit [31:0] mode0, bit [31:0] mode1,
                                      int max_hits, int parity_pct, int upstream_pct,
                                      int fixed_hits = -1); /*verilator no_inline_task*/
    Event ev = new();
    ev.idx   = idx;
    ev.tag   = tag;
    ev.mode0 = mode0;
    ev.mode1 = mode1;
    for (int l = 0; l < LAYERS; l++) begin
      int n;
      word_t w;
      n = (fixed_hits >= 0) ? fixed_hits : $urandom_range(max_hits);
      for (int h = 0; h < n; h++) begin
        logic [15:0] coord;
        case ($urandom_range(
            7
        ))
          0: coord = 16'h8000;
          1: coord = 16'h7FFF;
          default: coord = $urandom();
        endcase
        w.data  = hit_word(coord, $urandom(), ($urandom_range(99) < parity_pct));
        w.tag   = tag;
        w.last  = 1'b0;
        w.pause = 0;
        ev.words[l].push_back(w);
      end
      w.data = end_word(
          ($urandom_range(
              99
          ) < upstream_pct) ? 8'($urandom_range(
              1, 255
          )) : 8'h00,
          ($urandom_range(
              199) < parity_pct)
      );
      w.tag = tag;
      w.last = 1'b1;
      w.pause = 0;
      ev.words[l].push_back(w);
    end
    return ev;
  endfunction

  function automatic bit layer_active(Event ev, int l);
    return ev.mode0[`TAK_M0_EIGHT] || (l < 6);
  endfunction

  // Expected hits, flags and dropped count from the event's own words. A layer in stop_finished
  // was finished while run was clear because its port had dropped the rest of the event: it keeps
  // the hits of the words it pushed, is not ahead, and flags JOIN_DROP.
  function automatic void compute(Event ev); /*verilator no_inline_task*/
    int cap;
    cap = (ev.mode1[`TAK_M1_HIT_CAP] > 256) ? 256 : int'(ev.mode1[`TAK_M1_HIT_CAP]);
    ev.flags = '0;
    ev.dropped = 0;
    for (int l = 0; l < LAYERS; l++) begin
      int kept;
      ev.hits[l].delete();
      if (!layer_active(ev, l)) continue;
      kept = 0;
      if (ev.stop_finished[l]) ev.flags[F_JOIN] = 1'b1;
      if (ev.words[l].size() == 0) begin
        if (!ev.stop_finished[l]) ev.flags[F_AHEAD] = 1'b1;
        continue;
      end
      foreach (ev.words[l][i]) begin
        word_t w;
        bit [7:0] d;
        w = ev.words[l][i];
        d = w.tag - ev.tag;
        if (d == 0) begin
          if (w.last) begin
            if (^w.data) ev.flags[F_PARITY] = 1'b1;
            else if (w.data[7:0] != 0) ev.flags[F_UPSTREAM] = 1'b1;
          end else if (^w.data) begin
            ev.dropped++;
            ev.flags[F_PARITY] = 1'b1;
          end else if (kept < cap) begin
            ev.hits[l].push_back(w.data[23:0]);
            kept++;
          end else begin
            ev.dropped++;
            ev.flags[F_CAP] = 1'b1;
          end
        end else if (d >= 128) begin
          ev.dropped++;
          ev.flags[F_BEHIND] = 1'b1;
        end else if (d > `TAK_TAG_AHEAD_LIMIT) begin
          ev.dropped++;
          ev.flags[F_BAD] = 1'b1;
        end else begin
          $fatal(1, "generator made an ahead word inside an event");
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Layer sources
  // ---------------------------------------------------------------------------

  word_t source[LAYERS][$];
  int valid_pct[LAYERS];
  bit [LAYERS-1:0] source_hold = '0;
  bit [LAYERS-1:0] took = '0;
  longint accepted[LAYERS];
  int accept_cycle[LAYERS];
  int words_queued = 0;

  // Catch-up points of the random traffic. Layers 0 to 5 wait at the first word of each event
  // in catch_up until layers 6 and 7 have taken every word before the event ahead of it.
  // words_before holds, per layer and event index, the words sent before that event.
  int catch_up[$];
  longint words_before[LAYERS][$];

  function automatic bit caught_up(int l);
    if (l >= 6) return 1;
    foreach (catch_up[k]) begin
      int idx;
      idx = catch_up[k];
      if (accepted[l] != words_before[l][idx]) continue;
      for (int m = 6; m < LAYERS; m++) if (accepted[m] < words_before[m][idx-1]) return 0;
    end
    return 1;
  endfunction

  task automatic enqueue(Event ev, bit register = 1); /*verilator no_inline_task*/
    if (register) expected[ev.idx] = ev;
    for (int l = 0; l < LAYERS; l++) begin
      foreach (ev.words[l][i]) source[l].push_back(ev.words[l][i]);
      words_queued += ev.words[l].size();
    end
  endtask

  always @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      took[l] = s_hit_tvalid[l] && s_hit_tready[l];
      if (took[l]) begin
        void'(source[l].pop_front());
        accepted[l]++;
        accept_cycle[l] = now();
      end
    end
  end

  always @(negedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      if (!(s_hit_tvalid[l] && !took[l])) begin
        s_hit_tvalid[l] = 1'b0;
        if (source[l].size() > 0 && !source_hold[l] && caught_up(l)) begin
          if (source[l][0].pause > 0) begin
            source[l][0].pause--;
          end else if ($urandom_range(99) < valid_pct[l]) begin
            s_hit_tvalid[l] = 1'b1;
            s_hit_tdata[l*32+:32] = source[l][0].data;
            s_hit_tuser[l*8+:8] = source[l][0].tag;
            s_hit_tlast[l] = source[l][0].last;
          end
        end
      end
      took[l] = 1'b0;
    end
  end

  function automatic bit sources_empty();
    for (int l = 0; l < LAYERS; l++) if (source[l].size() > 0) return 0;
    return 1;
  endfunction

  task automatic wait_sources_empty();
    while (!sources_empty()) @(posedge clk);
  endtask

  // Drop whatever the sources still hold, including a word on the bus
  task automatic clear_sources();
    @(negedge clk);
    for (int l = 0; l < LAYERS; l++) source[l].delete();
    s_hit_tvalid = '0;
    took = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Downstream release model
  // ---------------------------------------------------------------------------

  typedef struct {
    int ctx;
    int due;
  } job_t;

  job_t ctx_jobs[$];
  job_t page_jobs[$];
  int release_min = 0;
  int release_max = 20;
  bit release_hold = 0;

  task automatic schedule_release(int ctx);
    job_t j;
    j.ctx = ctx;
    j.due = now() + $urandom_range(release_min, release_max);
    if (ctx_jobs.size() > 0 && ctx_jobs[$].due > j.due) j.due = ctx_jobs[$].due;
    ctx_jobs.push_back(j);
    j.due = now() + $urandom_range(release_min, release_max);
    if (page_jobs.size() > 0 && page_jobs[$].due > j.due) j.due = page_jobs[$].due;
    page_jobs.push_back(j);
  endtask

  always @(negedge clk) begin
    ctx_release  = '0;
    page_release = '0;
    if (!release_hold) begin
      while (ctx_jobs.size() > 0 && ctx_jobs[0].due <= now() && !ctx_release[ctx_jobs[0].ctx]) begin
        ctx_release[ctx_jobs[0].ctx] = 1'b1;
        void'(ctx_jobs.pop_front());
      end
      while (page_jobs.size() > 0 && page_jobs[0].due <= now() &&
             !page_release[page_jobs[0].ctx]) begin
        page_release[page_jobs[0].ctx] = 1'b1;
        void'(page_jobs.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode commits
  // ---------------------------------------------------------------------------

  typedef struct {
    bit        by_tag;
    int        target;
    bit [31:0] mode0;
    bit [31:0] mode1;
  } commit_t;

  commit_t commits[$];
  int gen_counter = 0;
  int last_started = -1;

  // Issue each commit after the previous one was taken
  task automatic commit_driver();
    while (commits.size() > 0) begin
      commit_t c;
      c = commits.pop_front();
      if (!c.by_tag) begin
        repeat ($urandom_range(0, 100)) @(posedge clk);
        // Only if it cannot run into the next tag-targeted commit
        if (commits.size() > 0 && last_started + 5 >= commits[0].target) continue;
      end
      @(negedge clk);
      gen_counter = (gen_counter + 1) % 256;
      pend_valid = 1'b1;
      pend_by_tag = c.by_tag;
      pend_tag = tag_of(c.target);
      pend_mode0 = c.mode0;
      pend_mode1 = c.mode1;
      pend_gen = 8'(gen_counter);
      @(posedge clk);
      while (!pend_taken) @(posedge clk);
      @(negedge clk);
      pend_valid = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // IG monitor and scoreboard
  // ---------------------------------------------------------------------------

  int base_tag_idx = 0;
  bit [7:0] base_tag = 0;

  function automatic bit [7:0] tag_of(int idx);
    return 8'(int'(base_tag) + idx - base_tag_idx);
  endfunction

  // Tracked active mode set
  bit [31:0] mon_mode0 = `TAK_M0_RESET;
  bit [31:0] mon_mode1 = `TAK_M1_RESET;
  bit [7:0] mon_gen = 0;
  int mon_target_tag = -1;
  int mon_ctx = 0;
  bit mon_open = 0;
  bit [`TAK_DESC_W-1:0] obs_desc;
  logic [23:0] obs_hits[LAYERS][$];
  int next_idx = 0;
  bit resync = 0;
  int resync_limit = 0;
  int events_seen = 0;
  int events_checked = 0;
  longint hits_seen = 0;
  int first_hdr_cycle = -1;
  int last_trl_cycle = 0;
  int dropped_seen[int];
  bit [7:0] flags_seen[int];
  int idle_drop_total = 0;
  int commits_taken = 0;
  int hit_cycles = 0;
  int tag_seen[int];

  always @(posedge clk) begin
    if (rst_n && idle_drops != 0) idle_drop_total += idle_drops;
  end

  function automatic void check_header(bit [`TAK_DESC_W-1:0] d);
    if (d[`TAK_D_GEN] != mon_gen)
      fail($sformatf("header gen %0d, expected %0d", d[`TAK_D_GEN], mon_gen));
    if (d[`TAK_D_CTX] != mon_ctx[0]) fail("header context out of order");
    if (d[`TAK_D_EIGHT] != mon_mode0[`TAK_M0_EIGHT] ||
        d[`TAK_D_THRESHOLD] != mon_mode0[`TAK_M0_THRESHOLD] ||
        d[`TAK_D_REQUIRED] != mon_mode0[`TAK_M0_REQUIRED] ||
        d[`TAK_D_DCW] != mon_mode1[`TAK_M1_DCW] ||
        d[`TAK_D_BITMAP_EN] != mon_mode0[`TAK_M0_BITMAP_EN] ||
        d[`TAK_D_RECOVERY_EN] != mon_mode0[`TAK_M0_RECOVERY_EN] ||
        d[`TAK_D_MON_EN] != mon_mode0[`TAK_M0_MON_EN] ||
        d[`TAK_D_CAP] != mon_mode0[`TAK_M0_CAP] ||
        d[`TAK_D_SHARE] != mon_mode0[`TAK_M0_SHARE] || d[`TAK_D_SELFTEST:`TAK_D_CHECK] != 0)
      fail($sformatf("header %018h does not match mode set %08h %08h", d, mon_mode0, mon_mode1));
    if (d[`TAK_D_CHAIN_ID] != chain_setting[`TAK_CH_ID] ||
        d[`TAK_D_CHAIN_UP] != chain_setting[`TAK_CH_UP] ||
        d[`TAK_D_CHAIN_DOWN] != chain_setting[`TAK_CH_DOWN] ||
        d[`TAK_DESC_W-1:`TAK_D_SPARE_LSB] != 0)
      fail($sformatf("header %018h does not carry the chain setting %03h", d, chain_setting));
    if (mon_target_tag >= 0 && d[`TAK_D_TAG] != mon_target_tag[7:0])
      fail($sformatf("commit for tag %0d applied at tag %0d", mon_target_tag, d[`TAK_D_TAG]));
    mon_target_tag = -1;
    mon_ctx++;
  endfunction

  function automatic void finish_event(bit [143:0] trl);
    bit [7:0] tag;
    int idx;
    Event ev;
    tag = obs_desc[`TAK_D_TAG];
    idx = -1;
    if (resync) begin
      for (int i = next_idx; i <= resync_limit; i++) begin
        if (expected.exists(i) && expected[i].tag == tag) begin
          idx = i;
          break;
        end
      end
      if (idx < 0) begin
        fail($sformatf("event tag %0d does not belong to the resumed traffic", tag));
        return;
      end
      resync = 0;
    end else begin
      idx = next_idx;
    end
    // Earlier events may only be missing when they are optional
    for (int i = next_idx; i < idx; i++) begin
      if (expected.exists(i)) begin
        if (!expected[i].optional) fail($sformatf("event %0d (tag %0d) lost", i, expected[i].tag));
        expected.delete(i);
      end
    end
    next_idx = idx + 1;
    events_seen++;
    tag_seen[idx] = 1;
    dropped_seen[idx] = trl[`TAK_T_DROPPED];
    flags_seen[idx] = trl[7:0];
    if (!expected.exists(idx)) begin
      fail($sformatf("unexpected event tag %0d", tag));
      return;
    end
    ev = expected[idx];
    expected.delete(idx);
    if (ev.tag != tag) begin
      fail($sformatf("event tag %0d, expected %0d", tag, ev.tag));
      return;
    end
    if (obs_desc[`TAK_D_EIGHT] != ev.mode0[`TAK_M0_EIGHT] ||
        mon_mode1[`TAK_M1_HIT_CAP] != ev.mode1[`TAK_M1_HIT_CAP])
      fail($sformatf(
           "tag %0d ran with mode %08h %08h, expected %08h %08h",
           tag,
           mon_mode0,
           mon_mode1,
           ev.mode0,
           ev.mode1
           ));
    for (int l = 0; l < LAYERS; l++) begin
      bit same;
      same = (obs_hits[l].size() == ev.hits[l].size());
      if (ev.prefix[l] && obs_hits[l].size() <= ev.hits[l].size()) same = 1;
      if (ev.loose_hits && obs_hits[l].size() == 0) same = 1;
      for (int i = 0; i < obs_hits[l].size() && i < ev.hits[l].size(); i++)
      if (obs_hits[l][i] !== ev.hits[l][i]) same = 0;
      if (!same) begin
        fail($sformatf(
             "tag %0d layer %0d: %0d hits, expected %0d",
             tag,
             l,
             obs_hits[l].size(),
             ev.hits[l].size()
             ));
        for (int i = 0; i < obs_hits[l].size() && i < ev.hits[l].size(); i++)
        if (obs_hits[l][i] !== ev.hits[l][i]) begin
          fail($sformatf("  hit %0d: %06h expected %06h", i, obs_hits[l][i], ev.hits[l][i]));
          break;
        end
      end
    end
    if (((trl[7:0] ^ ev.flags) & ~ev.loose_flags) != 0 || trl[31:8] != 0)
      fail(
          $sformatf(
          "tag %0d flags %08h, expected %02h (loose %02h)", tag, trl[31:0], ev.flags, ev.loose_flags
          ));
    if (!ev.loose_dropped && trl[`TAK_T_DROPPED] != ((ev.dropped > 16'hFFFF) ? 16'hFFFF : ev.dropped))
      fail($sformatf("tag %0d dropped %0d, expected %0d", tag, trl[`TAK_T_DROPPED], ev.dropped));
    if (trl[143:48] != 0) fail($sformatf("tag %0d trailer counts not zero", tag));
    events_checked++;
  endfunction

  // Expected tag against the model's tag of the open event, from the cycle after the header to
  // the cycle before the trailer. The next event can start in the trailer cycle, and its tag
  // then shows at once.
  int open_tag = -1;
  int tag_checks = 0;

  function automatic int model_tag(bit [7:0] header_tag);
    if (!resync) return expected.exists(next_idx) ? int'(expected[next_idx].tag) : -1;
    for (int i = next_idx; i <= resync_limit; i++)
      if (expected.exists(i) && expected[i].tag == header_tag) return int'(expected[i].tag);
    return -1;
  endfunction

  function automatic void check_tag(int want, string when);
    tag_checks++;
    if (expected_tag !== 8'(want))
      fail($sformatf("expected tag %0d %s, model %0d ", expected_tag, when, want));
  endfunction

  always @(posedge clk) begin
    if (rst_n && !dp_flush && mon_open && open_tag >= 0 && !(ig_valid && ig_kind == `TAK_K_TRL))
      check_tag(open_tag, "in an open event");
    if (!rst_n || dp_flush) begin
      mon_open = 0;
    end else if (ig_valid) begin
      case (ig_kind)
        `TAK_K_HDR: begin
          if (mon_open) fail("header inside an event");
          mon_open = 1;
          obs_desc = ig_data[`TAK_DESC_W-1:0];
          check_header(obs_desc);
          open_tag = model_tag(obs_desc[`TAK_D_TAG]);
          for (int l = 0; l < LAYERS; l++) obs_hits[l].delete();
          if (first_hdr_cycle < 0) first_hdr_cycle = now();
        end
        `TAK_K_DATA: begin
          if (!mon_open) fail("hits outside an event");
          hit_cycles++;
          for (int l = 0; l < LAYERS; l++) begin
            if (ig_lane_valid[l]) begin
              obs_hits[l].push_back(ig_data[l*24+:24]);
              hits_seen++;
            end
          end
        end
        `TAK_K_TRL: begin
          if (!mon_open) fail("trailer outside an event");
          mon_open = 0;
          finish_event(ig_data[143:0]);
          schedule_release(obs_desc[`TAK_D_CTX]);
          last_trl_cycle = now();
        end
        default: fail("bad item kind");
      endcase
    end
    if (rst_n && pend_taken) begin
      commits_taken++;
      mon_mode0 = pend_mode0;
      mon_mode1 = pend_mode1;
      mon_gen = pend_gen;
      mon_target_tag = pend_by_tag ? int'(pend_tag) : -1;
    end
    if (rst_n && ig_valid && ig_kind == `TAK_K_HDR) last_started = next_idx;
  end

  // ---------------------------------------------------------------------------
  // Scenario helpers
  // ---------------------------------------------------------------------------

  int seed;
  string test_name;
  int events;
  int max_hits;
  int parity_pct;
  int upstream_pct;
  int inject_pct;
  int six_pct;
  int late_pct;
  bit [31:0] mode0_now;
  bit [31:0] mode1_now;

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The monitor and the model restart after a port reset or a flush
  task automatic restart_model(bit port_reset);
    ctx_jobs.delete();
    page_jobs.delete();
    mon_ctx  = 0;
    mon_open = 0;
    if (port_reset) begin
      mon_mode0 = `TAK_M0_RESET;
      mon_mode1 = `TAK_M1_RESET;
      mon_gen = 0;
      mon_target_tag = -1;
    end
  endtask

  // Random injection of a stale word and a word with a corrupted tag
  task automatic inject(Event ev);
    for (int l = 0; l < LAYERS; l++) begin
      if (!layer_active(ev, l) || ev.words[l].size() < 2) continue;
      if ($urandom_range(99) < inject_pct) begin
        word_t w;
        w.data  = hit_word($urandom(), $urandom(), 0);
        w.tag   = ev.tag - 8'($urandom_range(1, 60));
        w.last  = 1'b0;
        w.pause = 0;
        ev.words[l].insert($urandom_range(1, ev.words[l].size() - 1), w);
      end
      if ($urandom_range(99) < inject_pct) begin
        word_t w;
        w.data  = hit_word($urandom(), $urandom(), 0);
        w.tag   = ev.tag + 8'($urandom_range(`TAK_TAG_AHEAD_LIMIT + 1, 127));
        w.last  = 1'b0;
        w.pause = 0;
        ev.words[l].insert($urandom_range(1, ev.words[l].size() - 1), w);
      end
    end
  endtask

  function automatic bit [31:0] random_mode0(bit eight);
    bit [31:0] m;
    m = $urandom();
    m[31:28] = 0;
    m[`TAK_M0_EIGHT] = eight;
    return m;
  endfunction

  function automatic bit [31:0] random_mode1(int cap_kind);
    bit [31:0] m;
    m = $urandom();
    m[31:25] = 0;
    case (cap_kind)
      0: m[`TAK_M1_HIT_CAP] = 9'($urandom_range(0, 511));
      1: m[`TAK_M1_HIT_CAP] = 9'($urandom_range(0, 30));
      default: m[`TAK_M1_HIT_CAP] = 9'd256;
    endcase
    return m;
  endfunction

  // Random traffic with tag-targeted and next-event commits
  task automatic scenario_random(int cap_kind); /*verilator no_inline_task*/
    int target;
    bit eight_before;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    mode0_now = `TAK_M0_RESET;
    mode1_now = `TAK_M1_RESET;
    eight_before = mode0_now[`TAK_M0_EIGHT];
    // Commit schedule
    target = $urandom_range(1, 8);
    while (target < events) begin
      commit_t c;
      c.by_tag = 1;
      c.target = target;
      c.mode0  = random_mode0($urandom_range(99) >= six_pct);
      c.mode1  = random_mode1(cap_kind);
      commits.push_back(c);
      if ($urandom_range(1)) begin
        commit_t n;
        n = c;
        n.by_tag = 0;
        n.target = target + 1;
        n.mode0 = random_mode0(c.mode0[`TAK_M0_EIGHT]);
        n.mode1 = random_mode1(cap_kind);
        n.mode1[`TAK_M1_HIT_CAP] = c.mode1[`TAK_M1_HIT_CAP];
        commits.push_back(n);
      end
      target += $urandom_range(8, 30);
    end
    fork
      commit_driver();
    join_none
    for (int i = 0; i < events; i++) begin
      Event ev;
      foreach (commits[k])
      if (commits[k].by_tag && commits[k].target == i) begin
        mode0_now = commits[k].mode0;
        mode1_now = commits[k].mode1;
      end
      ev = make_event(i, tag_of(i), mode0_now, mode1_now, max_hits, parity_pct, upstream_pct);
      inject(ev);
      for (int l = 0; l < LAYERS; l++) begin
        if ($urandom_range(99) < late_pct) ev.words[l][0].pause = $urandom_range(50, 300);
      end
      compute(ev);

      // Layers 6 and 7 can fall behind by many events while six layers are active, and the
      // next 8-layer event then waits for their backlog, which can run past the timeout. No
      // timeout is expected here, so the first 8-layer event waits for them at the source.
      for (int l = 0; l < LAYERS; l++) words_before[l].push_back(accepted[l] + source[l].size());
      if (ev.mode0[`TAK_M0_EIGHT] && !eight_before) catch_up.push_back(i);
      eight_before = ev.mode0[`TAK_M0_EIGHT];
      enqueue(ev);
    end
  endtask

  // Plain traffic of n events from index first, with the reset mode set
  task automatic plain_events(int first, int n, int hits = -1); /*verilator no_inline_task*/
    for (int i = first; i < first + n; i++) begin
      Event ev;
      ev = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, max_hits, 0, 0, hits);
      compute(ev);
      enqueue(ev);
    end
  endtask

  task automatic wait_idle(int limit); /*verilator no_inline_task*/
    int start;
    start = now();
    while (!(idle && expected.size() == 0 && sources_empty())) begin
      @(posedge clk);
      if (now() - start > limit) begin
        fail($sformatf(
             "not idle after %0d cycles: %0d events outstanding, idle %0b",
             limit,
             expected.size(),
             idle
             ));
        break;
      end
    end
  endtask

  // Tag errors around expected tag 10
  task automatic scenario_tags(); /*verilator no_inline_task*/
    base_tag = 8;
    base_tag_idx = 0;
    for (int i = 0; i < 24; i++) begin
      Event ev;
      ev = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 12, 0, 0);
      if (tag_of(i) == 10) begin
        // One corrupted layer-3 tag far ahead: that word alone is lost
        ev.words[3].delete();
        for (int h = 0; h < 6; h++) begin
          word_t w;
          w.data  = hit_word($urandom(), $urandom(), 0);
          w.tag   = (h == 2) ? 8'd74 : 8'd10;
          w.last  = 0;
          w.pause = 0;
          ev.words[3].push_back(w);
        end
        ev.words[3].push_back('{data: end_word(0, 0), tag: 8'd10, last: 1, pause: 0});
      end
      if (tag_of(i) == 13) ev.words[2].delete();  // layer 2 skips an event: ahead
      if (tag_of(i) == 15) begin
        // stale word in the middle of layer 4
        ev.words[4].insert(ev.words[4].size() - 1,
                           '{data: hit_word(1, 2, 0), tag: 8'd14, last: 0, pause: 0});
      end
      if (tag_of(i) >= 17 && tag_of(i) <= 20) ev.words[1].delete();  // four ahead, the limit
      if (tag_of(i) == 22) begin
        // tag far behind
        ev.words[5].insert(0, '{data: hit_word(1, 2, 0), tag: 8'd150, last: 0, pause: 0});
      end
      compute(ev);
      enqueue(ev);
    end
  endtask

  // One layer ends an event late; the others wait for it before the next event
  task automatic scenario_late(bit cut); /*verilator no_inline_task*/
    int   late_layer;
    int   half;
    Event ev;
    base_tag = $urandom();
    base_tag_idx = 0;
    late_layer = 5;
    timeout = cut ? 16'd100 : 16'd1000;
    plain_events(0, 3);
    ev = make_event(3, tag_of(3), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 40);
    half = 20;
    ev.words[late_layer][half].pause = 400;
    compute(ev);
    if (cut) begin
      int late_words;
      late_words = ev.words[late_layer].size() - half;
      while (ev.hits[late_layer].size() > half) void'(ev.hits[late_layer].pop_back());
      ev.flags[F_TIMEOUT] = 1;
      ev.prefix[late_layer] = 0;
      ev.loose_dropped = 1;
      $display("late layer: %0d words expected to be dropped after the timeout", late_words);
    end
    enqueue(ev);
    wait_sources_empty();
    for (int i = 4; i < 10; i++) begin
      Event e2;
      e2 = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 20, 0, 0);
      compute(e2);
      if (cut && i < 6) e2.loose_dropped = 1;
      enqueue(e2);
    end
    wait_idle(20000);
    if (cut) begin
      int total;
      total = 0;
      for (int i = 3; i < 6; i++) if (dropped_seen.exists(i)) total += dropped_seen[i];
      if (total != 21) fail($sformatf("late words dropped %0d, expected 21", total));
      else $display("late words dropped after the timeout: %0d", total);
      if (!flags_seen.exists(3) || !flags_seen[3][F_TIMEOUT]) fail("no timeout on the late event");
    end else begin
      for (int i = 0; i < 10; i++)
      if (flags_seen.exists(i) && flags_seen[i][F_TIMEOUT])
        fail("timeout although nothing was late beyond it");
    end
  endtask

  // Late words of a layer cut by the timeout reach the head around the cycle in which the next
  // event starts, from two cycles before it to two after. Every late word is counted in that
  // next event, and the rounds must include one with a late word dropped in the start cycle.
  int late_at_start = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_event.start && (dut.u_event.drop != '0)) late_at_start++;
  end

  task automatic scenario_late_start(); /*verilator no_inline_task*/
    int late_layer;
    int first;
    base_tag = $urandom();
    base_tag_idx = 0;
    late_layer = 6;
    timeout = 16'd100;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
    first = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      for (int late_count = 1; late_count <= 4; late_count++) begin
        Event  next;
        word_t late [$];
        plain_events(first, 2, 3);
        send_cut_event(first + 2, late_layer, late_count, late);

        // The late words and the next event's words leave their sources in the same cycle
        source_hold = '1;
        next = make_event(first + 3, tag_of(first + 3), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 6);
        compute(next);
        next.dropped += late_count;
        if (offset > 0) late[0].pause = offset;
        for (int l = 0; l < LAYERS; l++) begin
          if (offset < 0 && l != late_layer) next.words[l][0].pause = -offset;
        end
        foreach (late[k]) source[late_layer].push_back(late[k]);
        words_queued += late_count;
        enqueue(next);
        plain_events(first + 4, 1, 3);
        @(posedge clk);
        source_hold = '0;
        wait_idle(5000);
        first += 5;
      end
    end
    $display("rounds with a late word dropped in the start cycle: %0d", late_at_start);
    if (late_at_start == 0) fail("no late word was dropped in the cycle of an event start");
  endtask

  // 8-layer event cut by the timeout on one layer, whose last late_count words go to late
  task automatic send_cut_event(int idx, int layer, int late_count, ref word_t late[$]);
    Event cut = make_event(idx, tag_of(idx), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 8);
    for (int k = 0; k < late_count; k++) late.push_front(cut.words[layer].pop_back());
    compute(cut);
    cut.flags[F_TIMEOUT] = 1'b1;
    enqueue(cut);
    wait_idle(5000);
  endtask

  // Event 2 with 240 hits on layer 0
  function automatic Event long_layer_event();
    Event ev = make_event(2, tag_of(2), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 4);
    ev.words[0].delete();
    for (int h = 0; h < 240; h++)
      ev.words[0].push_back('{data: hit_word($urandom(), $urandom(), 0), tag: tag_of(2), last: 0,
                            pause: 0});
    ev.words[0].push_back('{data: end_word(0, 0), tag: tag_of(2), last: 1, pause: 0});
    return ev;
  endfunction

  // One layer with 240 buffered hits, the others with few, under a short timeout
  task automatic scenario_buffered(); /*verilator no_inline_task*/
    Event ev;
    base_tag = $urandom();
    base_tag_idx = 0;
    timeout = 16'd50;
    release_hold = 1;
    plain_events(0, 2, 3);
    ev = long_layer_event();
    compute(ev);
    enqueue(ev);
    wait_sources_empty();
    repeat (20) @(posedge clk);
    release_hold = 0;
    plain_events(3, 4);
    wait_idle(20000);
    for (int i = 0; i < 7; i++)
      if (flags_seen.exists(i) && flags_seen[i][F_TIMEOUT])
        fail("buffered hits were cut by the timeout");
  endtask

  // Layer 3 stops short of its tlast while layer 0 still pops 240 buffered hits when the count
  // reaches the timeout. The timeout must wait for layer 0's tlast and close layer 3 alone, whose
  // late words are counted in the next event.
  task automatic scenario_timeout_stream(); /*verilator no_inline_task*/
    Event ev;
    Event next;
    word_t late[$];
    base_tag = $urandom();
    base_tag_idx = 0;
    timeout = 16'd50;
    release_hold = 1;
    plain_events(0, 2, 3);
    ev = long_layer_event();
    for (int k = 0; k < 3; k++) late.push_front(ev.words[3].pop_back());
    compute(ev);
    ev.flags[F_TIMEOUT] = 1'b1;
    enqueue(ev);
    wait_sources_empty();
    repeat (20) @(posedge clk);
    release_hold = 0;
    wait_idle(20000);
    foreach (late[k]) source[3].push_back(late[k]);
    words_queued += late.size();
    next = make_event(3, tag_of(3), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 3);
    for (int l = 0; l < LAYERS; l++) next.words[l][0].pause = 10;
    compute(next);
    next.dropped += late.size();
    enqueue(next);
    plain_events(4, 2, 3);
    wait_idle(20000);
  endtask

  // Change from 6 to 8 layers while events are queued
  task automatic scenario_six_to_eight(); /*verilator no_inline_task*/
    commit_t c;
    base_tag = $urandom();
    base_tag_idx = 0;
    release_hold = 1;
    c.by_tag = 1;
    c.target = 0;
    c.mode0 = `TAK_M0_RESET;
    c.mode0[`TAK_M0_EIGHT] = 0;
    c.mode1 = `TAK_M1_RESET;
    commits.push_back(c);
    c.target = 5;
    c.mode0[`TAK_M0_EIGHT] = 1;
    commits.push_back(c);
    c.target = 9;
    c.mode0[`TAK_M0_EIGHT] = 0;
    commits.push_back(c);
    c.target = 12;
    c.mode0[`TAK_M0_EIGHT] = 1;
    commits.push_back(c);
    fork
      commit_driver();
    join_none
    for (int i = 0; i < 16; i++) begin
      Event ev;
      bit [31:0] m0;
      m0 = `TAK_M0_RESET;
      m0[`TAK_M0_EIGHT] = !((i < 5) || (i >= 9 && i < 12));
      ev = make_event(i, tag_of(i), m0, `TAK_M1_RESET, 16, 0, 0);
      compute(ev);
      enqueue(ev);
    end
    // Everything queued before the first event may run
    wait_sources_empty();
    repeat (20) @(posedge clk);
    release_hold = 0;
    wait_idle(20000);
  endtask

  // Layers 6 and 7 skip three 6-layer events in a row and send their words once those events
  // have ended, just before or well before an 8-layer event. Every leftover word is dropped
  // without count or flag.
  task automatic scenario_six_leftover(); /*verilator no_inline_task*/
    commit_t c;
    base_tag = $urandom();
    base_tag_idx = 0;
    c.by_tag = 1;
    c.mode1 = `TAK_M1_RESET;
    for (int round = 0; round < 2; round++) begin
      c.target = 6 * round;
      c.mode0 = `TAK_M0_RESET;
      c.mode0[`TAK_M0_EIGHT] = 0;
      commits.push_back(c);
      c.target = 6 * round + 4;
      c.mode0[`TAK_M0_EIGHT] = 1;
      commits.push_back(c);
    end
    fork
      commit_driver();
    join_none
    for (int round = 0; round < 2; round++) begin
      int first;
      first = 6 * round;
      for (int i = first; i < first + 6; i++) begin
        Event ev;
        bit [31:0] m0;
        m0 = `TAK_M0_RESET;
        m0[`TAK_M0_EIGHT] = (i >= first + 4);
        ev = make_event(i, tag_of(i), m0, `TAK_M1_RESET, 0, 0, 0, 6);
        if (i >= first + 1 && i <= first + 3) begin
          ev.words[6].delete();
          ev.words[7].delete();
        end
        if (i == first + 4) begin
          for (int l = 0; l < LAYERS; l++) ev.words[l][0].pause = (round == 0) ? 0 : 100;
        end
        compute(ev);
        if (i == first + 4) begin
          // Leftovers go in once the skipped events are out
          wait_idle(20000);
          for (int k = first + 1; k <= first + 3; k++) begin
            for (int l = 6; l < LAYERS; l++) begin
              for (int h = 0; h < 12; h++)
              source[l].push_back('{data: hit_word($urandom(), $urandom(), 0), tag: tag_of(k),
                                  last: 0, pause: 0});
              source[l].push_back('{data: end_word(0, 0), tag: tag_of(k), last: 1, pause: 0});
              words_queued += 13;
            end
          end
        end
        enqueue(ev);
      end
      wait_idle(20000);
    end
  endtask

  // Layers 6 and 7 skip 130 6-layer events in a row. Words of the second one are older than the
  // last 127 remembered, so they are counted in the 8-layer event that follows and, 129 tags
  // back, flagged as a bad tag. Words of the eleventh and of the newest are dropped without
  // count.
  task automatic scenario_six_window(); /*verilator no_inline_task*/
    commit_t c;
    Event ev;
    base_tag = $urandom();
    base_tag_idx = 0;
    release_min = 1;
    release_max = 3;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
    c.by_tag = 1;
    c.mode1 = `TAK_M1_RESET;
    c.target = 0;
    c.mode0 = `TAK_M0_RESET;
    c.mode0[`TAK_M0_EIGHT] = 0;
    commits.push_back(c);
    c.target = 130;
    c.mode0[`TAK_M0_EIGHT] = 1;
    commits.push_back(c);
    fork
      commit_driver();
    join_none
    for (int i = 0; i < 130; i++) begin
      bit [31:0] m0;
      m0 = `TAK_M0_RESET;
      m0[`TAK_M0_EIGHT] = 0;
      ev = make_event(i, tag_of(i), m0, `TAK_M1_RESET, 0, 0, 0, 1);
      ev.words[6].delete();
      ev.words[7].delete();
      compute(ev);
      enqueue(ev);
    end
    wait_idle(50000);
    for (int l = 6; l < LAYERS; l++) begin
      source[l].push_back('{data: hit_word(1, 2, 0), tag: tag_of(1), last: 0, pause: 0});
      source[l].push_back('{data: end_word(0, 0), tag: tag_of(1), last: 1, pause: 0});
      source[l].push_back('{data: hit_word(3, 4, 0), tag: tag_of(10), last: 0, pause: 0});
      source[l].push_back('{data: end_word(0, 0), tag: tag_of(10), last: 1, pause: 0});
      source[l].push_back('{data: hit_word(3, 4, 0), tag: tag_of(129), last: 0, pause: 0});
      source[l].push_back('{data: end_word(0, 0), tag: tag_of(129), last: 1, pause: 0});
      words_queued += 6;
    end
    ev = make_event(130, tag_of(130), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 2);
    compute(ev);
    ev.dropped += 4;
    ev.flags[F_BAD] = 1'b1;
    enqueue(ev);
    wait_idle(20000);
  endtask

  // A layer cut by the timeout in an 8-layer event sends its late words only after the 6-layer
  // event that follows has ended without that layer's tlast. The late words are counted, in the
  // event current when they go or the next one started, and never flagged, while the words of
  // the 6-layer event on layers 6 and 7 go without count. The next event runs with six or eight
  // layers, and some rounds send part of the late words while the 6-layer event runs.
  task automatic scenario_cut_six(); /*verilator no_inline_task*/
    commit_t c;
    int first;
    int round;
    base_tag = $urandom();
    base_tag_idx = 0;
    timeout = 16'd100;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;

    // Schedule of commits: 6 layers for the third event of each round, then six or eight
    c.by_tag = 1;
    c.mode1 = `TAK_M1_RESET;
    first = 0;
    for (int six_next = 0; six_next < 2; six_next++) begin
      for (int late_count = 1; late_count <= 3; late_count++) begin
        for (int part = 0; part <= late_count; part++) begin
          c.mode0 = `TAK_M0_RESET;
          c.target = first + 2;
          c.mode0[`TAK_M0_EIGHT] = 0;
          commits.push_back(c);
          c.target = first + 3 + six_next;
          c.mode0[`TAK_M0_EIGHT] = 1;
          commits.push_back(c);
          first += 4 + six_next;
        end
      end
    end
    fork
      commit_driver();
    join_none

    first = 0;
    round = 0;
    for (int six_next = 0; six_next < 2; six_next++) begin
      for (int late_count = 1; late_count <= 3; late_count++) begin
        for (int part = 0; part <= late_count; part++) begin
          int late_layer;
          bit [31:0] six_mode0;
          Event six;
          Event next;
          word_t late[$];
          word_t held[LAYERS][$];
          late_layer = 6 + round % 2;
          six_mode0 = `TAK_M0_RESET;
          six_mode0[`TAK_M0_EIGHT] = 0;

          // 8-layer event whose late layer is cut
          plain_events(first, 1, 3);
          send_cut_event(first + 1, late_layer, late_count, late);

          // 6-layer event with nothing on layers 6 and 7, while the first late words go
          six = make_event(first + 2, tag_of(first + 2), six_mode0, `TAK_M1_RESET, 0, 0, 0, 3);
          for (int l = 6; l < LAYERS; l++) begin
            foreach (six.words[l][k]) held[l].push_back(six.words[l][k]);
            six.words[l].delete();
          end
          for (int l = 0; l < 6; l++) six.words[l][0].pause = 20;
          compute(six);
          six.dropped += part;
          for (int k = 0; k < part; k++) source[late_layer].push_back(late[k]);
          words_queued += part;
          enqueue(six);
          wait_idle(5000);

          // The rest of the late words, then the 6-layer event's words, ahead of the next event
          next = make_event(first + 3, tag_of(first + 3), six_next ? six_mode0 : `TAK_M0_RESET,
                            `TAK_M1_RESET, 0, 0, 0, 3);
          compute(next);
          next.dropped += late_count - part;
          if (six_next || round % 4 < 2) begin
            for (int l = 0; l < 6; l++) next.words[l][0].pause = 10;
          end else if (part < late_count) begin
            late[part].pause = 10;
          end
          for (int k = part; k < late_count; k++) source[late_layer].push_back(late[k]);
          words_queued += late_count - part;
          for (int l = 6; l < LAYERS; l++) begin
            foreach (held[l][k]) source[l].push_back(held[l][k]);
            words_queued += held[l].size();
          end
          enqueue(next);
          if (six_next) plain_events(first + 4, 1, 3);
          wait_idle(5000);
          first += 4 + six_next;
          round++;
        end
      end
    end
  endtask

  // Run cleared with 30 of 65 words of an event delivered on every layer. With
  // lag set, layer 7 has delivered only part of the event before, so it must
  // keep pushing words older than the stop tag.
  task automatic scenario_run_clear(bit lag); /*verilator no_inline_task*/
    Event ev[$];
    int n;
    int dropped_words;
    int sent[LAYERS];
    base_tag = $urandom();
    base_tag_idx = 0;
    n = 4;
    for (int i = 0; i <= n; i++) begin
      Event e;
      e = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 10, 0, 0, (i == n) ? 64 : -1);
      compute(e);
      expected[i] = e;
      ev.push_back(e);
    end
    // Words delivered before run is cleared
    for (int l = 0; l < LAYERS; l++) begin
      sent[l] = 0;
      for (int i = 0; i < n; i++) begin
        foreach (ev[i].words[l][k]) begin
          if (lag && l == LAYERS - 1 && i == n - 1 && k >= 2) break;
          source[l].push_back(ev[i].words[l][k]);
          sent[l]++;
        end
      end
      if (!(lag && l == LAYERS - 1))
        for (int k = 0; k < 30; k++) begin
          source[l].push_back(ev[n].words[l][k]);
          sent[l]++;
        end
    end
    wait_sources_empty();
    @(negedge clk);
    run_next = 1'b0;
    @(negedge clk);
    idle_drop_total = 0;
    // The rest of the traffic
    for (int l = 0; l < LAYERS; l++) begin
      int skip;
      skip = sent[l];
      for (int i = 0; i <= n; i++) begin
        foreach (ev[i].words[l][k]) begin
          if (skip > 0) skip--;
          else source[l].push_back(ev[i].words[l][k]);
        end
      end
    end
    dropped_words = 0;
    for (int i = n + 1; i < n + 3; i++) begin
      Event later;
      later = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 10, 0, 0);
      enqueue(later, 0);
      for (int l = 0; l < LAYERS; l++) dropped_words += later.words[l].size();
    end
    wait_idle(20000);
    repeat (10) @(posedge clk);
    if (!idle) fail("not idle after run clear");
    if (idle_drop_total != dropped_words)
      fail($sformatf("idle drops %0d, expected %0d", idle_drop_total, dropped_words));
    else $display("idle drops after run clear: %0d", idle_drop_total);
    if (!tag_seen.exists(n)) fail("event cut by run clear did not complete");
    if (tag_seen.exists(n + 1)) fail("event after the stop tag was processed");
    check_tag(0, "once forgotten after run clear");

    // Run again: layers join at the next boundary and the tag is learned again. A busy
    // check-pattern holds the start, so the words wait while the tag is still forgotten.
    @(negedge clk);
    run_next = 1'b1;
    @(negedge clk);
    bank_held = 1'b1;
    next_idx = n + 3;
    base_tag_idx = n + 3;
    base_tag = tag_of(n + 3) + 8'd40;
    begin
      longint taken = accepted[0];
      int held = 0;
      plain_events(n + 3, 3);
      for (int cycle = 0; cycle < 1000 && held < 40; cycle++) begin
        @(posedge clk);
        if (accepted[0] != taken) begin
          check_tag(0, "with words waiting and the tag forgotten");
          held++;
        end
      end
      if (held == 0) fail("no word taken while check-pattern held the start");
    end
    @(negedge clk);
    bank_held = 1'b0;
    wait_idle(20000);
  endtask

  // Run changed next to a chosen word of lock-step traffic. A word taken in the cycle before the
  // change is judged with the old run, a word taken in the cycle of the change with the new one.
  int taken_at[LAYERS][$];

  always @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++)
    if (rst_n && s_hit_tvalid[l] && s_hit_tready[l]) taken_at[l].push_back(now());
  end

  // Cycle of each layer's newest push
  int push_at[LAYERS];

  always @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) if (rst_n && dut.push[l]) push_at[l] = now();
  end

  // Events of hits + 1 words on every layer, queued so that every layer takes them in lock-step.
  // Only the events in keep are expected. A lag holds the last layer back by that many cycles
  // ahead of the second event, and a lead holds every layer back ahead of the first.
  task automatic edge_events(int first, int n, int hits, bit keep[$], int lag = 0,
                             int lead = 0); /*verilator no_inline_task*/
    @(posedge clk);
    #0.2;
    for (int l = 0; l < LAYERS; l++) taken_at[l].delete();
    for (int i = first; i < first + n; i++) begin
      Event ev;
      ev = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, hits);
      if (i == first) for (int l = 0; l < LAYERS; l++) ev.words[l][0].pause = lead;
      if (i == first + 1) ev.words[LAYERS-1][0].pause = lag;
      compute(ev);
      enqueue(ev, keep[i-first]);
    end
  endtask

  // Change run next to word k, which is taken in the cycle before the change when early is set
  // and in the cycle of the change otherwise. run_next is set a word ahead, as the change takes
  // effect a cycle later, so word 0 in the cycle of the change needs a lead of one cycle.
  task automatic edge_run(int k, bit value, bit early, int layers = LAYERS);
    int change;
    do @(negedge clk); while (taken_at[0].size() < (early ? k : k - 1));
    run_next = value;
    change = now() + 1;
    while (taken_at[0].size() <= k) @(posedge clk);
    for (int l = 0; l < layers; l++)
      if (taken_at[l][k] != change - (early ? 1 : 0))
        fail($sformatf(
             "layer %0d took word %0d in cycle %0d, run changed in cycle %0d",
             l,
             k,
             taken_at[l][k],
             change
             ));
  endtask

  task automatic edge_idle_drops(string name, int expected_drops); /*verilator no_inline_task*/
    wait_idle(5000);
    repeat (10) @(posedge clk);
    if (idle_drop_total != expected_drops)
      fail($sformatf("%s: idle drops %0d, expected %0d", name, idle_drop_total, expected_drops));
    else $display("%s: %0d idle drops", name, idle_drop_total);
    idle_drop_total = 0;
  endtask

  // Next events at a tag far from the last, which only works once the expected tag is forgotten
  task automatic edge_jump(int first);
    base_tag = tag_of(first) + 8'd40;
    base_tag_idx = first;
    next_idx = first;
  endtask

  task automatic scenario_run_edge(); /*verilator no_inline_task*/
    int hits = 5;
    int words = hits + 1;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
    base_tag = $urandom();
    base_tag_idx = 0;
    @(negedge clk);
    run_next = 1'b0;
    repeat (5) @(negedge clk);
    idle_drop_total = 0;

    // 0 to 1, first word taken before: it is an idle drop, the layers stay out and the rest of
    // the event is dropped while they join, which flags the next event
    next_idx = 1;
    edge_events(0, 2, hits, '{0, 1});
    expected[1].flags[F_JOIN] = 1'b1;
    expected[1].dropped += LAYERS * (words - 1);
    edge_run(0, 1'b1, 1);
    edge_idle_drops("set, word before", LAYERS);

    // The same with the first word taken in the cycle of the set: both events are pushed
    @(negedge clk);
    run_next = 1'b0;
    repeat (11) @(negedge clk);
    edge_jump(2);
    edge_events(2, 2, hits, '{1, 1}, 0, 1);
    edge_run(0, 1'b1, 0);
    edge_idle_drops("set, word in the cycle", 0);

    // 1 to 0, the first word of the second event taken before: it is pushed, so the stop tag is
    // that event's and every layer pushes it up to its tlast
    edge_events(4, 3, hits, '{1, 1, 0});
    edge_run(words, 1'b0, 1);
    edge_idle_drops("clear, word before", LAYERS * words);

    // The same with that word taken in the cycle of the clear: the stop tag is the first event's
    @(negedge clk);
    run_next = 1'b1;
    repeat (5) @(negedge clk);
    edge_jump(7);
    edge_events(7, 3, hits, '{1, 0, 0});
    edge_run(words, 1'b0, 0);
    edge_idle_drops("clear, word in the cycle", 2 * LAYERS * words);

    // The first clear again with the last layer idle when it takes effect. The others push the
    // next event's first word, so that layer must push the event too.
    @(negedge clk);
    run_next = 1'b1;
    repeat (5) @(negedge clk);
    edge_jump(10);
    edge_events(10, 3, hits, '{1, 1, 0}, 4);
    edge_run(words, 1'b0, 1, LAYERS - 1);
    edge_idle_drops("clear, word before, one layer behind", LAYERS * words);

    // Clear and set again two cycles later with every layer stopped and empty: the expected tag
    // is forgotten in between, so traffic resumes at any tag
    @(negedge clk);
    run_next = 1'b1;
    @(negedge clk);
    edge_jump(13);
    plain_events(13, 3, hits);
    wait_idle(5000);
    repeat (10) @(negedge clk);
    run_next = 1'b0;
    repeat (2) @(negedge clk);
    run_next = 1'b1;
    repeat (5) @(negedge clk);
    check_tag(0, "once forgotten, before traffic resumes");
    edge_jump(16);
    plain_events(16, 3, hits);
    edge_idle_drops("clear and set two cycles apart", 0);
  endtask

  // Traffic cut by a port reset, resumed at an event boundary with another tag
  task automatic scenario_reset(int count); /*verilator no_inline_task*/
    int first;
    bit [7:0] bases[4] = '{8'd200, 8'd60, 8'd250, 8'd10};
    first = 0;
    base_tag = bases[0];
    base_tag_idx = 0;
    for (int r = 0; r < count; r++) begin
      int n;
      int first_cycle;
      n = $urandom_range(6, 20);
      plain_events(first, n);
      // Cut somewhere in the middle of the traffic
      repeat ($urandom_range(50, 400)) @(posedge clk);
      clear_sources();
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      // Every layer is ready in the first cycle after the reset. run takes effect in the next,
      // and the first word of the next traffic is on the bus then.
      restart_model(1);

      // The reset discards the cut events, so the next one out must be the first of the new
      // traffic. A search by tag could take a cut event whose tag repeats the new base.
      for (int i = first; i < first + n; i++) expected.delete(i);
      first += n;
      next_idx = first;
      base_tag = bases[(r+1)%4];
      base_tag_idx = first;
      source_hold = '1;
      plain_events(first, 4);
      rst_n = 1'b1;
      #0.1;
      if (s_hit_tready !== '1) fail($sformatf("s_hit_tready %b in the first cycle after reset", s_hit_tready));
      @(negedge clk);
      for (int l = 0; l < LAYERS; l++) begin
        s_hit_tvalid[l] = 1'b1;
        s_hit_tdata[l*32+:32] = source[l][0].data;
        s_hit_tuser[l*8+:8] = source[l][0].tag;
        s_hit_tlast[l] = source[l][0].last;
      end
      source_hold = '0;
      first_cycle = now();
      @(posedge clk);
      #0.5;
      for (int l = 0; l < LAYERS; l++)
      if (accept_cycle[l] != first_cycle)
        fail($sformatf("layer %0d: no transfer in the first cycle after reset", l));
      first += 4;
      wait_idle(20000);
    end
  endtask

  // Events of the same size on every layer, sent in lock-step
  task automatic lockstep_events(int first, int n);
    for (int i = first; i < first + n; i++) plain_events(i, 1, $urandom_range(0, 20));
  endtask

  // Flushes in mid-traffic; the next transfer is on the bus when flush busy ends
  task automatic scenario_flush(int count); /*verilator no_inline_task*/
    int first;
    int join_checked = 0;
    base_tag = $urandom();
    base_tag_idx = 0;
    first = 0;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
    for (int r = 0; r < count; r++) begin
      int n;
      int first_cycle;
      int resume[LAYERS];
      int low;
      int high;
      int join_words;
      n = $urandom_range(8, 20);
      lockstep_events(first, n);
      repeat ($urandom_range(5, 80)) @(posedge clk);
      // Where each layer stands: the first event it will push after the flush
      @(negedge clk);
      dp_flush_next   = 1'b1;
      flush_busy_next = 1'b1;
      @(negedge clk);
      dp_flush_next = 1'b0;
      low = first + n;
      high = first;
      join_words = 0;
      for (int l = 0; l < LAYERS; l++) begin
        int pos;
        int rest;
        pos = 0;
        rest = source[l].size();
        resume[l] = first + n;
        // Walk back from the end of the queue to the event of the head word
        for (int i = first + n - 1; i >= first; i--) begin
          int size;
          size = expected.exists(i) ? expected[i].words[l].size() : 0;
          if (rest > size) begin
            rest -= size;
          end else begin
            resume[l] = (rest == size) ? i : i + 1;
            break;
          end
        end
        if (rest == 0) resume[l] = first + n;
        // Words left of the cut event are dropped while the layer joins
        join_words += source[l].size();
        for (int i = resume[l]; i < first + n; i++)
        if (expected.exists(i)) join_words -= expected[i].words[l].size();
        if (resume[l] < low) low = resume[l];
        if (resume[l] > high) high = resume[l];
      end
      @(negedge clk);
      $display("flush at cycle %0d: events %0d to %0d queued, layers resume at %0d to %0d", now(),
               first, first + n - 1, low, high);
      restart_model(0);
      for (int i = first; i < first + n; i++) begin
        if (!expected.exists(i)) continue;
        if (i < high) begin
          expected[i].optional = 1;
          expected[i].loose_hits = 1;
          expected[i].loose_dropped = 1;
          expected[i].loose_flags = 8'hFF;
        end
        if (i < high + 2) begin
          expected[i].loose_dropped = 1;
          expected[i].loose_flags |= (1 << F_JOIN) | (1 << F_BEHIND) | (1 << F_AHEAD);
        end
      end
      resync = 1;
      resync_limit = high;
      repeat ($urandom_range(2, 12)) @(negedge clk);
      flush_busy_next = 1'b0;
      @(negedge clk);
      first_cycle = now();
      // Sources keep their words; every layer with a word waiting transfers now
      @(posedge clk);
      #0.5;
      for (int l = 0; l < LAYERS; l++)
      if (source[l].size() > 0 && s_hit_tvalid[l] && accept_cycle[l] != first_cycle)
        fail($sformatf("layer %0d: no transfer in the first cycle after the flush", l));
      lockstep_events(first + n, 4);
      for (int i = first + n; i < first + n + 2; i++) begin
        expected[i].loose_dropped = 1;
        expected[i].loose_flags |= (1 << F_JOIN) | (1 << F_BEHIND) | (1 << F_AHEAD);
      end
      wait_idle(30000);
      begin
        int total;
        total = 0;
        for (int i = high; i < high + 2; i++) if (dropped_seen.exists(i)) total += dropped_seen[i];
        if (total != join_words)
          fail($sformatf("join drops %0d after the flush, expected %0d", total, join_words));
        if (join_words > 0 && !(flags_seen.exists(high) && flags_seen[high][F_JOIN]))
          fail("first event after the flush has no join flag");
        if (join_words > 0) join_checked++;
      end
      first += n + 4;
    end
    $display("flushes with layers cut mid-event: %0d of %0d", join_checked, count);
  endtask

  // Stops with layers outside push mode. There is no timeout, so an event that misses the words
  // of a layer owed up to the stop tag never ends.
  function automatic Event stop_event(int idx, int hits = 3); /*verilator no_inline_task*/
    Event ev;
    ev = make_event(idx, tag_of(idx), `TAK_M0_RESET, `TAK_M1_RESET, max_hits, 0, 0, hits);
    compute(ev);
    return ev;
  endfunction

  task automatic send_words(Event ev, int l, int from = 0, int upto = -1); /*verilator no_inline_task*/
    if (upto < 0) upto = ev.words[l].size();
    for (int w = from; w < upto; w++) source[l].push_back(ev.words[l][w]);
  endtask

  task automatic stop_clear();
    wait_sources_empty();
    repeat (5) @(negedge clk);
    run_next = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  task automatic stop_jump(int first, bit [7:0] offset);
    base_tag = tag_of(first) + offset;
    base_tag_idx = first;
    next_idx = first;
  endtask

  task automatic scenario_stop(string name); /*verilator no_inline_task*/
    Event ev[$];
    int k;
    int drops;
    timeout = 16'd0;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    k = $urandom_range(LAYERS - 1);
    drops = 0;
    case (name)
      // Layer k sends nothing until run is cleared, then events 0 and 1 and the next one
      "unjoined": begin
        for (int i = 0; i < 3; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k) continue;
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        stop_clear();
        for (int i = 0; i < 3; i++) send_words(ev[i], k);
        drops = ev[2].words[k].size();
      end
      // Layer k takes the first words of event 0 while run is clear and is still inside it when
      // run is set and cleared again. It drops the rest of event 0 and pushes event 1. Its words
      // come back to back, so its port holds a word in every cycle after the tlast of event 0,
      // and event 0 finds layer k ahead. With a gap before event 1, the port stands empty after
      // that tlast, and layer k is finished at the stop instead.
      "mid_drop", "mid_gap": begin
        bit gap;
        gap = (name == "mid_gap");
        valid_pct[k] = 100;
        for (int i = 0; i < 3; i++) ev.push_back(stop_event(i, 4));
        if (gap) ev[1].words[k][0].pause = 20;
        run_next = 1'b0;
        repeat (5) @(negedge clk);
        send_words(ev[0], k, 0, 2);
        wait_sources_empty();
        repeat (5) @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k) continue;
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        stop_clear();
        send_words(ev[0], k, 2);
        send_words(ev[1], k);
        send_words(ev[2], k);
        drops = ev[0].words[k].size() + ev[2].words[k].size();
        ev[0].words[k].delete();
        ev[0].stop_finished[k] = gap;
        compute(ev[0]);
        expected[0] = ev[0];
        expected[1] = ev[1];
      end
      // Layer k passes the first stop tag, run is set and cleared again one event later, and
      // layer k then owes that event too
      "rerun": begin
        for (int i = 0; i < 4; i++) ev.push_back(stop_event(i));
        for (int i = 0; i < 3; i++) expected[i] = ev[i];
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k) continue;
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        stop_clear();
        send_words(ev[0], k);
        send_words(ev[1], k);
        wait_sources_empty();
        repeat (30) @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        for (int l = 0; l < LAYERS; l++) if (l != k) send_words(ev[2], l);
        stop_clear();
        send_words(ev[2], k);
        send_words(ev[3], k);
        drops = ev[3].words[k].size();
      end
      // Layer j holds back the tlast of the stop tag, so the stop stays. Layer k has passed it,
      // and its next 130 events come round to at or before the stop tag, but are still dropped.
      "passed": begin
        int j;
        j = (k + 1 + $urandom_range(LAYERS - 2)) % LAYERS;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l, 0, (l == j) ? ev[1].words[l].size() - 1 : -1);
        end
        stop_clear();
        for (int i = 2; i < 132; i++) begin
          Event later;
          later = stop_event(i, 0);
          send_words(later, k);
          drops += later.words[k].size();
        end
        wait_sources_empty();
        repeat (20) @(negedge clk);
        source[j].push_back(ev[1].words[j][$]);
      end
      // Once the stop is forgotten and nothing has been pushed since, a stop takes no word, not
      // even one at or before the old stop tag
      "no_push": begin
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        stop_clear();
        edge_idle_drops("first stop", 0);
        check_tag(0, "once forgotten after the first stop");
        @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        repeat (5) @(negedge clk);
        run_next = 1'b0;
        repeat (5) @(negedge clk);
        stop_jump(2, 8'd128 + 8'($urandom_range(127)));
        ev.push_back(stop_event(2));
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[2], l);
          drops += ev[2].words[l].size();
        end
      end
      // A flush after the stop forgets the stop tag, so layer k pushes nothing
      "flush": begin
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k) continue;
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        stop_clear();
        @(negedge clk);
        dp_flush_next   = 1'b1;
        flush_busy_next = 1'b1;
        @(negedge clk);
        dp_flush_next = 1'b0;
        restart_model(0);
        repeat (4) @(negedge clk);
        flush_busy_next = 1'b0;
        send_words(ev[0], k);
        send_words(ev[1], k);
        drops = ev[0].words[k].size() + ev[1].words[k].size();
      end
      // Layer k passes the stop tag and sends 128 more events, all dropped. Run is then set for
      // pulse cycles with no word taken anywhere and cleared again, so the stop tag stays. The
      // next two events of layer k lie at or before the stop tag again, and layer k has taken
      // the tlast of the stop tag and later words, so they are dropped as well.
      "pulse": begin
        int j;
        int pulse;
        if (!$value$plusargs("pulse=%d", pulse)) pulse = 1;
        j = (k + 1 + $urandom_range(LAYERS - 2)) % LAYERS;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l, 0, (l == j) ? ev[1].words[l].size() - 1 : -1);
        end
        stop_clear();
        for (int i = 2; i < 130; i++) begin
          Event later;
          later = stop_event(i, 0);
          send_words(later, k);
          drops += later.words[k].size();
        end
        wait_sources_empty();
        repeat (20) @(negedge clk);
        $display("pulse of %0d cycles, layer %0d passed, layer %0d holds the stop, stop tag %0d",
                 pulse, k, j, tag_of(1));
        run_next = 1'b1;
        repeat (pulse) @(negedge clk);
        run_next = 1'b0;
        repeat (10) @(negedge clk);
        for (int i = 130; i < 132; i++) begin
          Event later;
          later = stop_event(i, 2);
          send_words(later, k);
          drops += later.words[k].size();
        end
        wait_sources_empty();
        repeat (20) @(negedge clk);
        source[j].push_back(ev[1].words[j][$]);
      end
      // Layer j has finished event 0 and sent nothing of event 1, the stop tag, when run is
      // cleared. Its next word carries a corrupted tag 20 after the stop tag, a hit word or an
      // end-event word, and the words of event 1 follow. The corrupted word is dropped and the
      // layer goes on up to the tlast.
      "badtag", "badtag_last": begin
        int j;
        word_t w;
        j = k;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          if (l != j) send_words(ev[1], l);
        end
        stop_clear();
        $display("layer %0d behind, stop tag %0d, corrupted tag %0d", j, tag_of(1), tag_of(1) + 8'd20);
        w.last  = (name == "badtag_last");
        w.data  = w.last ? end_word(0, 0) : hit_word($urandom(), $urandom(), 0);
        w.tag   = tag_of(1) + 8'd20;
        w.pause = 0;
        source[j].push_back(w);
        send_words(ev[1], j);
        drops = 1;
      end
      // Layer k has pushed the hit words of event 1, the stop tag, when run is cleared, and its
      // tlast then comes with a corrupted tag, 20 later or 7 earlier. It ends an event that began
      // with the stop tag, so it is the tlast of the stop tag all the same and the layer leaves
      // push mode. The later tlast is dropped at the port, the earlier one is pushed and dropped
      // as behind. The layer is then finished at the stop, with its hits, and nothing waits for
      // the timeout.
      "late_tlast", "early_tlast": begin
        word_t w;
        bit late;
        late = (name == "late_tlast");
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l, 0, (l == k) ? ev[1].words[l].size() - 1 : -1);
        end
        w.last  = 1'b1;
        w.data  = end_word(0, 0);
        w.tag   = late ? tag_of(1) + 8'd20 : tag_of(1) - 8'd7;
        w.pause = 0;
        void'(ev[1].words[k].pop_back());
        if (!late) ev[1].words[k].push_back(w);
        ev[1].stop_finished[k] = 1'b1;
        compute(ev[1]);
        expected[0] = ev[0];
        expected[1] = ev[1];
        stop_clear();
        $display("layer %0d, stop tag %0d, tlast tagged %0d", k, tag_of(1), w.tag);
        source[k].push_back(w);
        drops = late;
      end
      // A flush cuts layer k inside event 0. The other layers push events 0 to 2, and layer k then
      // drops the rest of event 0 while run is set, with a hit word whose tag is corrupted to 9
      // after event 0's. Run is cleared with event 2 as the stop tag. The later word was taken
      // while run was set, so layer k has not passed the stop tag. It is finished at the stop in
      // event 0, and joins at its next boundary to push events 1 and 2. Its join drops come after
      // event 0 has started, so they flag event 1 and are counted there.
      "run_later": begin
        word_t w;
        int joined;
        for (int i = 0; i < 3; i++) ev.push_back(stop_event(i));
        send_words(ev[0], k, 0, 2);
        wait_sources_empty();
        repeat (5) @(negedge clk);
        dp_flush_next   = 1'b1;
        flush_busy_next = 1'b1;
        @(negedge clk);
        dp_flush_next = 1'b0;
        restart_model(0);
        repeat (4) @(negedge clk);
        flush_busy_next = 1'b0;
        @(negedge clk);
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k) continue;
          for (int i = 0; i < 3; i++) send_words(ev[i], l);
        end
        wait_sources_empty();
        repeat (20) @(negedge clk);
        w.last  = 1'b0;
        w.data  = hit_word($urandom(), $urandom(), 0);
        w.tag   = tag_of(0) + 8'd9;
        w.pause = 0;
        send_words(ev[0], k, 2, ev[0].words[k].size() - 1);
        source[k].push_back(w);
        send_words(ev[0], k, ev[0].words[k].size() - 1);
        joined = ev[0].words[k].size() - 1;
        ev[0].words[k].delete();
        ev[0].stop_finished[k] = 1'b1;
        compute(ev[0]);
        ev[1].flags[F_JOIN] = 1'b1;
        ev[1].dropped += joined;
        for (int i = 0; i < 3; i++) expected[i] = ev[i];
        stop_clear();
        $display("layer %0d, stop tag %0d, later word %0d taken while run was set", k, tag_of(2),
                 w.tag);
        send_words(ev[1], k);
        send_words(ev[2], k);
      end
      // After a stop that forgets the expected tag, layer 6 sends events up to tag 110 while run
      // is clear, all dropped, and run is set in the cycle after its last tlast is taken, so that
      // nothing is forgotten in between. Every layer restarts at tag 0, and every layer but 6
      // pushes events 0 to 2. Run is cleared before layer 6 sends anything, and layer 6 then sends
      // events 0 to 2. Its idle traffic left no remembered tag, so it is not finished at the stop,
      // and it joins for the stop tag, so the events come out whole.
      "stale_end": begin
        int idle_words;
        int change;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        for (int i = 0; i < 2; i++) expected[i] = ev[i];
        for (int l = 0; l < LAYERS; l++) for (int i = 0; i < 2; i++) send_words(ev[i], l);
        stop_clear();
        edge_idle_drops("first stop", 0);
        check_tag(0, "once forgotten after the first stop");
        stop_jump(2, 8'd100 - tag_of(2));
        valid_pct[6] = 100;
        taken_at[6].delete();
        idle_words = 0;
        for (int i = 2; i <= 12; i++) begin
          Event idle_event;
          idle_event = stop_event(i, 2);
          send_words(idle_event, 6);
          idle_words += idle_event.words[6].size();
        end
        do @(negedge clk); while (taken_at[6].size() < idle_words - 1);
        run_next = 1'b1;
        change   = now() + 1;
        while (taken_at[6].size() < idle_words) @(posedge clk);
        if (taken_at[6][idle_words-1] != change - 1)
          fail($sformatf("last idle word taken in cycle %0d, run set in cycle %0d",
                         taken_at[6][idle_words-1], change));
        edge_idle_drops("idle traffic on layer 6", idle_words);
        stop_jump(20, 8'd0 - tag_of(20));
        ev.delete();
        for (int i = 0; i < 3; i++) begin
          ev.push_back(stop_event(20 + i));
          expected[20+i] = ev[i];
          for (int l = 0; l < LAYERS; l++) if (l != 6) send_words(ev[i], l);
        end
        stop_clear();
        for (int i = 0; i < 3; i++) send_words(ev[i], 6);
      end
      // Layer k takes the first hit word of event 0 while run is clear, so its port is inside
      // the event when run is set, and drops the rest of event 0 while it joins. The other layers
      // push event 0, and run is cleared with event 0 waiting for layer k, which has already taken
      // its tlast. Layer k is finished at the stop, whether it then sends event 1 or nothing.
      // With flush, layer k pushes two words of event 0 and a flush cuts it there instead.
      "dropped", "dropped_quiet", "dropped_flush": begin
        int cut;
        int joined;
        cut = (name == "dropped_flush") ? 2 : 1;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        if (name == "dropped_flush") begin
          send_words(ev[0], k, 0, cut);
          wait_sources_empty();
          repeat (5) @(negedge clk);
          dp_flush_next   = 1'b1;
          flush_busy_next = 1'b1;
          @(negedge clk);
          dp_flush_next = 1'b0;
          restart_model(0);
          repeat (4) @(negedge clk);
          flush_busy_next = 1'b0;
          @(negedge clk);
        end else begin
          run_next = 1'b0;
          repeat (5) @(negedge clk);
          send_words(ev[0], k, 0, cut);
          wait_sources_empty();
          repeat (5) @(negedge clk);
          run_next = 1'b1;
          repeat (2) @(negedge clk);
          drops = cut;
        end
        send_words(ev[0], k, cut);
        wait_sources_empty();
        repeat (5) @(negedge clk);
        joined = ev[0].words[k].size() - cut;
        ev[0].words[k].delete();
        ev[0].stop_finished[k] = 1'b1;
        compute(ev[0]);
        // The join drops of layer k flag event 0 as well, and are counted in it
        ev[0].dropped += joined;
        expected[0] = ev[0];
        for (int l = 0; l < LAYERS; l++) if (l != k) send_words(ev[0], l);
        stop_clear();
        for (int l = 0; l < LAYERS; l++) begin
          if (l == k && name == "dropped_quiet") continue;
          send_words(ev[1], l);
          drops += ev[1].words[l].size();
        end
      end
      // Every layer has pushed events 0 and 1, so its newest pushed word is the tlast of the stop
      // tag when run is cleared, and layer k takes a stale hit word three tags before the stop tag
      // in the first cycle in which run is clear. Layer k left push mode at the clear and has
      // passed the stop tag, so the word is an idle drop, and the expected tag is forgotten. The
      // stale event's tlast follows, also dropped, so that layer k is at a boundary when traffic
      // resumes.
      "stale_clear": begin
        word_t w;
        word_t w_last;
        int change;
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        wait_idle(5000);
        repeat (10) @(negedge clk);
        valid_pct[k] = 100;
        taken_at[k].delete();
        w.last  = 1'b0;
        w.data  = hit_word($urandom(), $urandom(), 0);
        w.tag   = tag_of(1) - 8'd3;
        w.pause = 0;
        w_last.last  = 1'b1;
        w_last.data  = end_word(0, 0);
        w_last.tag   = w.tag;
        w_last.pause = 0;
        // After the source has driven this edge, so that the word goes on the bus at the next
        @(negedge clk);
        #0.1;
        run_next = 1'b0;
        change   = now() + 1;
        source[k].push_back(w);
        source[k].push_back(w_last);
        while (taken_at[k].size() == 0) @(negedge clk);
        if (taken_at[k][0] != change)
          fail($sformatf("stale word taken in cycle %0d, run cleared in cycle %0d", taken_at[k][0],
                         change));
        $display("layer %0d, stop tag %0d, stale tag %0d taken in the cycle of the clear", k,
                 tag_of(1), w.tag);
        drops = 2;
      end
      // Every layer has pushed events 0 and 1 and everything has drained when run is cleared for
      // one cycle. Every layer's newest pushed word is the tlast of the stop tag, so every layer
      // leaves push mode at the clear, and the expected tag is forgotten then.
      "blip": begin
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          send_words(ev[1], l);
        end
        wait_idle(5000);
        repeat (10) @(negedge clk);
        run_next = 1'b0;
        @(negedge clk);
        run_next = 1'b1;
        repeat (10) @(negedge clk);
        check_tag(0, "after run was clear for one cycle");
      end
      // Layer k has pushed event 0 only when run is cleared, with event 1 as the stop tag. It then
      // sends event 1 and, back to back, 40 later events, which are dropped at its port. Once event
      // 1 has ended, no layer is in push mode and every FIFO is empty while those words still
      // stream in, so the expected tag is forgotten.
      "stream": begin
        for (int i = 0; i < 2; i++) ev.push_back(stop_event(i));
        expected[0] = ev[0];
        expected[1] = ev[1];
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          if (l != k) send_words(ev[1], l);
        end
        stop_clear();
        valid_pct[k] = 100;
        send_words(ev[1], k);
        for (int i = 2; i < 42; i++) begin
          Event later;
          later = stop_event(i, 1);
          send_words(later, k);
          drops += later.words[k].size();
        end
        while (!tag_seen.exists(1)) @(negedge clk);
        repeat (20) @(negedge clk);
        if (source[k].size() < 10) fail("the dropped words of layer k ended too early");
        $display("layer %0d streams dropped words, %0d still queued", k, source[k].size());
        check_tag(0, "while dropped words stream in");
      end
      // Layer k has pushed event 0 only when run is cleared, with event 1 as the stop tag. Its next
      // word is a hit word with a later tag, dropped while the layer stays in push mode, so that
      // it opens the layer's next event. Run is set, and layer k pushes event 1, whose tlast ends
      // that event. Run is cleared again, and layer k's newest pushed word is the tlast of the
      // stop tag S, so the layer leaves push mode at the clear and drops its later stale event
      // three tags before S. In first_dropped the hit word is tagged 20 after event 1 and S is
      // event 1, the tlast's own tag. In first_ahead it carries event 2's tag, and the other
      // layers push event 2 while run is set, so S is event 2, the first word's tag. Event 2
      // waits for layer k, which is then finished at the stop. With clear, the stale hit word is
      // taken in the first cycle in which run is clear. The stale tlast comes 20 cycles later, as
      // it would replace the end tag that finishes layer k. With push, layer j holds back its tlast
      // of event 2 and takes it in the last cycle in which run is set, so that a push is judged in
      // the cycle before the stale hit word.
      "first_dropped", "first_dropped_clear", "first_ahead", "first_ahead_clear",
      "first_ahead_push": begin
        word_t w;
        word_t stale;
        word_t stale_last;
        bit ahead;
        bit push_before;
        bit clear_now;
        bit [7:0] stop;
        int change;
        int j;
        ahead = (name == "first_ahead" || name == "first_ahead_clear" ||
                 name == "first_ahead_push");
        push_before = (name == "first_ahead_push");
        clear_now = (name == "first_dropped_clear" || name == "first_ahead_clear" || push_before);
        j = push_before ? (k + 1 + $urandom_range(LAYERS - 2)) % LAYERS : k;
        for (int i = 0; i < 3; i++) ev.push_back(stop_event(i));
        ev[2].words[k].delete();
        ev[2].stop_finished[k] = 1'b1;
        compute(ev[2]);
        expected[0] = ev[0];
        expected[1] = ev[1];
        if (ahead) expected[2] = ev[2];
        stop = ahead ? tag_of(2) : tag_of(1);
        for (int l = 0; l < LAYERS; l++) begin
          send_words(ev[0], l);
          if (l != k) send_words(ev[1], l);
        end
        stop_clear();
        w.last  = 1'b0;
        w.data  = hit_word($urandom(), $urandom(), 0);
        w.tag   = ahead ? tag_of(2) : tag_of(1) + 8'd20;
        w.pause = 0;
        source[k].push_back(w);
        wait_sources_empty();
        repeat (5) @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        if (ahead) begin
          for (int l = 0; l < LAYERS; l++) begin
            if (l == k) continue;
            if (push_before && l == j) send_words(ev[2], l, 0, ev[2].words[l].size() - 1);
            else send_words(ev[2], l);
          end
        end
        wait_sources_empty();
        repeat (10) @(negedge clk);
        send_words(ev[1], k);
        while (!tag_seen.exists(1)) @(negedge clk);
        repeat (20) @(negedge clk);
        stale.last  = 1'b0;
        stale.data  = hit_word($urandom(), $urandom(), 0);
        stale.tag   = stop - 8'd3;
        stale.pause = 0;
        stale_last.last  = 1'b1;
        stale_last.data  = end_word(0, 0);
        stale_last.tag   = stale.tag;
        stale_last.pause = 20;
        $display("layer %0d, first word tagged %0d dropped, stop tag %0d, stale tag %0d", k, w.tag,
                 stop, stale.tag);
        if (clear_now) begin
          valid_pct[k] = 100;
          taken_at[k].delete();
          if (push_before) begin
            valid_pct[j] = 100;
            taken_at[j].delete();
            @(negedge clk);
            #0.1;
            source[j].push_back(ev[2].words[j][$]);
          end
          @(negedge clk);
          #0.1;
          run_next = 1'b0;
          change   = now() + 1;
          source[k].push_back(stale);
          source[k].push_back(stale_last);
          while (taken_at[k].size() == 0) @(negedge clk);
          if (taken_at[k][0] != change)
            fail($sformatf("stale word taken in cycle %0d, run cleared in cycle %0d",
                           taken_at[k][0], change));
          if (push_before) begin
            if (taken_at[j].size() == 0 || taken_at[j][0] != change - 1 || push_at[j] != change)
              fail($sformatf("layer %0d pushed its tlast in cycle %0d, run cleared in cycle %0d",
                             j, push_at[j], change));
            $display("layer %0d pushed in cycle %0d, before the stale word", j, push_at[j]);
          end
        end else begin
          stop_clear();
          source[k].push_back(stale);
          source[k].push_back(stale_last);
        end
        drops = 3;
      end
      default: $fatal(1, "unknown stop case %s", name);
    endcase
    edge_idle_drops(name, drops);
    check_tag(0, "once forgotten after the stop");

    // Traffic resumes at an unrelated tag
    @(negedge clk);
    run_next = 1'b1;
    @(negedge clk);
    stop_jump(200, 8'($urandom_range(30, 220)));
    plain_events(200, 3, 3);
    edge_idle_drops("resumed", 0);
  endtask

  // The timeout expiring next to a stop finish. Layer k takes the first word of event T while run
  // is clear, and drops the rest while run is set once the other layers have pushed T and the
  // timer runs. Run is cleared near the cycle in which the timeout expires, a cycle later in each
  // round. Layer k is then finished at the stop (JOIN_DROP) or closed by the timeout (TIMEOUT),
  // and both when the two meet in one cycle, which the sweep must reach. The join drops flag the
  // next event, a plain one.
  int stop_expiries = 0;
  int expiries_first = 0;
  int expiries_after = 0;
  bit stop_held = 0;
  int timer_start = -1;
  bit timer_seen = 0;

  // Expiries in the cycle in which the stop finish conditions first hold, and in the cycle after
  always @(posedge clk) begin
    bit held;
    held = rst_n &&
        ((dut.u_event.stop_ready & dut.u_event.active_reg & ~dut.u_event.finished_reg) != '0);
    if (rst_n && dut.u_event.expire && held) begin
      stop_expiries++;
      if (stop_held) expiries_after++;
      else expiries_first++;
    end
    stop_held = held;
    if (rst_n && dut.u_event.timer_on_reg && !timer_seen) timer_start = now();
    timer_seen = dut.u_event.timer_on_reg;
  end

  task automatic scenario_stop_timeout(); /*verilator no_inline_task*/
    int first;
    int met;
    int meets;
    int first_offset;
    int after_offset;
    timeout = 16'd40;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    first = 0;
    met = 0;
    meets = 0;
    first_offset = 99;
    after_offset = 99;
    for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
    for (int offset = -6; offset <= 6; offset++) begin
      Event ev;
      Event plain;
      int k;
      int joined;
      int expiries;
      int firsts;
      int afters;
      k = $urandom_range(LAYERS - 1);
      @(negedge clk);
      run_next = 1'b0;
      repeat (5) @(negedge clk);
      ev = stop_event(first, 3);
      send_words(ev, k, 0, 1);
      wait_sources_empty();
      repeat (5) @(negedge clk);
      run_next = 1'b1;
      repeat (2) @(negedge clk);
      for (int l = 0; l < LAYERS; l++) if (l != k) send_words(ev, l);
      timer_start = -1;
      while (timer_start < 0) @(negedge clk);
      send_words(ev, k, 1);
      joined = ev.words[k].size() - 1;
      ev.words[k].delete();
      ev.stop_finished[k] = 1'b1;
      compute(ev);
      ev.flags[F_JOIN] = 1'b0;
      ev.loose_flags = (1 << F_JOIN) | (1 << F_TIMEOUT);
      expected[first] = ev;
      expiries = stop_expiries;
      firsts = expiries_first;
      afters = expiries_after;
      while (now() < timer_start + int'(timeout) + offset - 2) @(negedge clk);
      run_next = 1'b0;
      edge_idle_drops($sformatf("offset %0d", offset), 1);
      check_tag(0, "once forgotten after the stop");
      if (!flags_seen.exists(first)) begin
        fail($sformatf("offset %0d: no event", offset));
      end else begin
        bit [7:0] flags;
        bit both;
        flags = flags_seen[first];
        both  = stop_expiries != expiries;
        if (expiries_first != firsts) first_offset = offset;
        if (expiries_after != afters) after_offset = offset;
        $display("offset %0d: layer %0d, flags %02h, %0s", offset, k, flags,
                 (expiries_first != firsts) ? "expiry as the stop finish conditions first hold" :
                 (expiries_after != afters) ? "expiry a cycle after the stop finish conditions" :
                 "apart");
        if (both && !(flags[F_JOIN] && flags[F_TIMEOUT]))
          fail($sformatf("offset %0d: flags %02h at a stop finish in the expiry cycle", offset,
                         flags));
        if (!both && (flags[F_JOIN] == flags[F_TIMEOUT]))
          fail($sformatf("offset %0d: flags %02h, JOIN_DROP or TIMEOUT expected", offset, flags));
        met += both;
        meets += flags[F_JOIN] && flags[F_TIMEOUT];
      end

      // The join drops of layer k go to the next event
      @(negedge clk);
      run_next = 1'b1;
      @(negedge clk);
      plain = stop_event(first + 1, 3);
      plain.flags[F_JOIN] = 1'b1;
      plain.dropped += joined;
      expected[first+1] = plain;
      for (int l = 0; l < LAYERS; l++) send_words(plain, l);
      stop_clear();
      edge_idle_drops($sformatf("plain event after offset %0d", offset), 0);
      first += 2;
    end
    $display("rounds with a stop finish in the expiry cycle: %0d", met);
    if (met == 0) fail("no stop finish met the expiry of the timeout");
    // The clear moves a cycle per round and the expiry does not. The stop finish comes a cycle
    // after its conditions, so the expiry meets it in two rounds next to each other, once in the
    // cycle in which the conditions first hold and once in the cycle after, and in no other.
    if ($test$plusargs("meet_once")) begin
      if (meets != 2)
        fail($sformatf("%0d rounds flagged both JOIN_DROP and TIMEOUT, expected 2", meets));
      if (first_offset == 99 || after_offset != first_offset - 1)
        fail($sformatf("expiry with the conditions at offset %0d, a cycle after them at %0d",
                       first_offset, after_offset));
    end
  endtask

  // Stops after restarts 128 to 255 tags after the stop tag of the traffic before. Every layer
  // is held at a word boundary somewhere in the six events of a round when run is cleared, and
  // the next event on every layer is dropped.
  task automatic scenario_restart_far(); /*verilator no_inline_task*/
    int first;
    int lead[4];
    lead = '{0, 128, 255, $urandom_range(129, 254)};
    timeout = 16'd0;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    first = 0;
    for (int r = 0; r < 4; r++) begin
      Event ev[$];
      word_t rest[LAYERS][$];
      int drops;
      if (r > 0) stop_jump(first, tag_of(first - 2) + 8'(lead[r]) - tag_of(first));
      @(negedge clk);
      run_next = 1'b1;
      @(negedge clk);
      for (int i = 0; i < 7; i++) begin
        ev.push_back(stop_event(first + i, -1));
        if (i < 6) expected[first+i] = ev[i];
      end
      for (int l = 0; l < LAYERS; l++) begin
        int cut;
        for (int i = 0; i < 6; i++) foreach (ev[i].words[l][w]) rest[l].push_back(ev[i].words[l][w]);
        cut = (l == r % LAYERS) ? rest[l].size() : $urandom_range(1, rest[l].size());
        repeat (cut) source[l].push_back(rest[l].pop_front());
      end
      stop_clear();
      drops = 0;
      for (int l = 0; l < LAYERS; l++) begin
        foreach (rest[l][w]) source[l].push_back(rest[l][w]);
        send_words(ev[6], l);
        drops += ev[6].words[l].size();
      end
      $display("round %0d: events from tag %0d, stop tag %0d", r, tag_of(first), tag_of(first + 5));
      edge_idle_drops($sformatf("round %0d", r), drops);
      check_tag(0, $sformatf("once forgotten after round %0d", r));
      first += 7;
    end

    // Traffic resumes at an unrelated tag
    @(negedge clk);
    run_next = 1'b1;
    @(negedge clk);
    stop_jump(first, 8'($urandom_range(30, 220)));
    plain_events(first, 3, 3);
    edge_idle_drops("resumed", 0);
  endtask

  // A mode commit for the next event started, or for the event of one tag
  task automatic commit_mode(bit by_tag, bit [7:0] tag, bit [31:0] mode0);
    @(negedge clk);
    gen_counter = (gen_counter + 1) % 256;
    pend_valid = 1'b1;
    pend_by_tag = by_tag;
    pend_tag = tag;
    pend_mode0 = mode0;
    pend_mode1 = `TAK_M1_RESET;
    pend_gen = 8'(gen_counter);
    fork
      begin
        @(posedge clk);
        while (!pend_taken) @(posedge clk);
        @(negedge clk);
        pend_valid = 1'b0;
      end
    join_none
  endtask

  // Run cleared, the stop drained and the expected tag forgotten, then set again with the next
  // events at an unrelated tag
  task automatic stop_and_forget(string name, int first);
    stop_clear();
    edge_idle_drops(name, 0);
    check_tag(0, $sformatf("once forgotten after %s", name));
    @(negedge clk);
    run_next = 1'b1;
    @(negedge clk);
    stop_jump(first, 8'($urandom_range(30, 220)));
  endtask

  // Every layer but k sends n events, and the timeout closes each of them on layer k. Once run
  // is cleared and the expected tag forgotten, traffic restarts at the last cut tag or one or
  // two before it, and layer k's words of the cut tag are new traffic, no late words.
  task automatic scenario_forget_cut(); /*verilator no_inline_task*/
    int first;
    timeout = 16'd300;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    first = 0;
    for (int n = 1; n <= 3; n++) begin
      for (int back = 0; back <= 2; back++) begin
        int k;
        k = $urandom_range(LAYERS - 1);
        $display("forget_cut: %0d events from tag %0d cut on layer %0d, restart at tag %0d", n,
                 tag_of(first), k, tag_of(first + n - 1) - 8'(back));
        for (int i = first; i < first + n; i++) begin
          Event ev;
          ev = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 3);
          ev.words[k].delete();
          compute(ev);
          // closed by the timeout, not ahead
          ev.flags[F_AHEAD]   = 1'b0;
          ev.flags[F_TIMEOUT] = 1'b1;
          enqueue(ev);
        end
        wait_idle(5000);
        stop_clear();
        edge_idle_drops("cut events", 0);
        check_tag(0, "once forgotten after the cut events");
        @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        stop_jump(first + n, 8'(-1 - back));
        plain_events(first + n, 4, 3);
        wait_idle(5000);
        stop_and_forget("restart at the cut tag", first + n + 4);
        first += n + 4;
      end
    end
  endtask

  // Layers 6 and 7 send nothing of n 6-layer events, which therefore end without them. Once run
  // is cleared and the expected tag forgotten, layers 6 and 7 send their words of those events,
  // which the ports drop, and traffic restarts with eight layers at one of those tags. The words
  // of layers 6 and 7 are new traffic, no leftovers.
  task automatic scenario_forget_six(); /*verilator no_inline_task*/
    int first;
    bit [31:0] six_mode0;
    timeout = 16'd0;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    first = 0;
    six_mode0 = `TAK_M0_RESET;
    six_mode0[`TAK_M0_EIGHT] = 1'b0;
    for (int n = 2; n <= 5; n++) begin
      for (int at = 0; at < n; at++) begin
        word_t held[LAYERS][$];
        int drops;
        $display("forget_six: %0d 6-layer events from tag %0d, restart at tag %0d", n,
                 tag_of(first), tag_of(first + at));
        commit_mode(0, 0, six_mode0);
        for (int i = first; i < first + n; i++) begin
          Event ev;
          ev = make_event(i, tag_of(i), six_mode0, `TAK_M1_RESET, 0, 0, 0, 3);
          for (int l = 6; l < LAYERS; l++) begin
            foreach (ev.words[l][w]) held[l].push_back(ev.words[l][w]);
            ev.words[l].delete();
          end
          compute(ev);
          enqueue(ev);
        end
        wait_idle(5000);
        stop_clear();
        edge_idle_drops("6-layer events", 0);
        check_tag(0, "once forgotten after the 6-layer events");
        drops = 0;
        for (int l = 6; l < LAYERS; l++) begin
          foreach (held[l][w]) source[l].push_back(held[l][w]);
          words_queued += held[l].size();
          drops += held[l].size();
        end
        edge_idle_drops("words of layers 6 and 7 after the stop", drops);
        stop_jump(first + n, 8'(at - n));
        commit_mode(1, tag_of(first + n), `TAK_M0_RESET);
        @(negedge clk);
        run_next = 1'b1;
        @(negedge clk);
        plain_events(first + n, 4, 3);
        wait_idle(5000);
        stop_and_forget("restart with eight layers", first + n + 4);
        first += n + 4;
      end
    end
  endtask

  // Layer 6 remembers tag X and then sends nothing while E moves on. Each round starts with run
  // clear and the expected tag forgotten: layer 6 takes the first word of event X, an idle drop,
  // run is set, and it drops the rest of X while it joins, so its port remembers X and stays out
  // of push mode. No other layer sends X. Events X+1 to X+lead-1 run with six layers, and layers
  // 6 and 7 send nothing of them. Event X+lead runs with eight layers, and run is cleared once
  // every layer but 6 has sent it. Layer 6 sends its words of X+lead 20 cycles after the clear,
  // and they join for the stop tag. The remembered tag went when E passed it, so the event waits
  // for them and keeps them, without JOIN_DROP. The join drops of X flag the first event.
  task automatic scenario_stale_end(int leads[$]); /*verilator no_inline_task*/
    bit [31:0] six_mode0;
    int first;
    timeout = 16'd0;
    release_min = 1;
    release_max = 3;
    base_tag = $urandom();
    base_tag_idx = 0;
    next_idx = 0;
    first = 0;
    six_mode0 = `TAK_M0_RESET;
    six_mode0[`TAK_M0_EIGHT] = 1'b0;
    valid_pct[6] = 100;
    @(negedge clk);
    run_next = 1'b0;
    repeat (5) @(negedge clk);
    foreach (leads[r]) begin
      Event cut;
      Event stop;
      int lead;
      int joined;
      lead = leads[r];
      $display("round %0d: layer 6 remembers tag %0d, stop at tag %0d, %0d tags later", r,
               tag_of(first), tag_of(first + lead), lead);

      // Layer 6 cut at the run set
      cut = make_event(first, tag_of(first), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0, 0, 4);
      send_words(cut, 6, 0, 1);
      wait_sources_empty();
      repeat (5) @(negedge clk);
      run_next = 1'b1;
      repeat (2) @(negedge clk);
      send_words(cut, 6, 1);
      joined = cut.words[6].size() - 1;
      wait_sources_empty();
      repeat (5) @(negedge clk);

      // Six layers up to the stop event, eight for it
      next_idx = first + 1;
      commit_mode(1, tag_of(first + 1), six_mode0);
      for (int i = first + 1; i < first + lead; i++) begin
        Event ev;
        ev = make_event(i, tag_of(i), six_mode0, `TAK_M1_RESET, 0, 0, 0, 1);
        ev.words[6].delete();
        ev.words[7].delete();
        compute(ev);
        if (i == first + 1) begin
          ev.flags[F_JOIN] = 1'b1;
          ev.dropped += joined;
        end
        enqueue(ev);
      end
      @(negedge clk);
      while (pend_valid) @(negedge clk);
      commit_mode(1, tag_of(first + lead), `TAK_M0_RESET);
      while (!tag_seen.exists(first + lead - 1)) @(negedge clk);

      // The stop event, layer 6 last
      stop = make_event(first + lead, tag_of(first + lead), `TAK_M0_RESET, `TAK_M1_RESET, 0, 0,
                        0, 3);
      compute(stop);
      expected[first+lead] = stop;
      for (int l = 0; l < LAYERS; l++) if (l != 6) send_words(stop, l);
      wait_sources_empty();
      repeat (5) @(negedge clk);
      run_next = 1'b0;
      repeat (20) @(negedge clk);
      send_words(stop, 6);
      edge_idle_drops($sformatf("round %0d", r), 1);
      check_tag(0, $sformatf("once forgotten after round %0d", r));
      first += lead + 1;
      stop_jump(first, 8'($urandom_range(30, 220)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int throughput_min;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("events=%d", events)) events = 300;
    if (!$value$plusargs("max_hits=%d", max_hits)) max_hits = 24;
    if (!$value$plusargs("parity=%d", parity_pct)) parity_pct = 3;
    if (!$value$plusargs("upstream=%d", upstream_pct)) upstream_pct = 5;
    if (!$value$plusargs("inject=%d", inject_pct)) inject_pct = 2;
    if (!$value$plusargs("six=%d", six_pct)) six_pct = 40;
    if (!$value$plusargs("late=%d", late_pct)) late_pct = 3;
    if (!$value$plusargs("release_max=%d", release_max)) release_max = 20;
    if (!$value$plusargs("throughput_min=%d", throughput_min)) throughput_min = 0;
    max_cycles = 400000;
    // The chain setting stays put for the run. It comes from the seed, so that the random
    // stream of the run is the same as without it.
    chain_setting = 10'((seed * 'h2F3B) >> 3) & 10'h30F;
    void'($urandom(seed));
    for (int l = 0; l < LAYERS; l++) begin
      int v;
      if (!$value$plusargs("valid=%d", v)) v = $urandom_range(30, 100);
      valid_pct[l] = v;
      accepted[l] = 0;
      accept_cycle[l] = -1;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // run takes effect a cycle after the reset
    @(negedge clk);

    case (test_name)
      "random": begin
        scenario_random(0);
        wait_idle(300000);
      end
      "hitcap": begin
        scenario_random(1);
        wait_idle(300000);
      end
      "tags": begin
        scenario_tags();
        wait_idle(50000);
      end
      "timeout_long": scenario_late(0);
      "timeout_cut": scenario_late(1);
      "late_start": scenario_late_start();
      "six_leftover": scenario_six_leftover();
      "six_window": scenario_six_window();
      "cut_six": scenario_cut_six();
      "timeout_stream": scenario_timeout_stream();
      "buffered": scenario_buffered();
      "six_to_eight": scenario_six_to_eight();
      "run_clear": scenario_run_clear(0);
      "run_clear_lag": scenario_run_clear(1);
      "run_edge": scenario_run_edge();
      "stop_unjoined": scenario_stop("unjoined");
      "stop_mid_drop": scenario_stop("mid_drop");
      "stop_rerun": scenario_stop("rerun");
      "stop_passed": scenario_stop("passed");
      "stop_no_push": scenario_stop("no_push");
      "stop_flush": scenario_stop("flush");
      "stop_pulse": scenario_stop("pulse");
      "stop_badtag": scenario_stop("badtag");
      "stop_badtag_last": scenario_stop("badtag_last");
      "stop_late_tlast": scenario_stop("late_tlast");
      "stop_mid_gap": scenario_stop("mid_gap");
      "stop_dropped": scenario_stop("dropped");
      "stop_dropped_quiet": scenario_stop("dropped_quiet");
      "stop_dropped_flush": scenario_stop("dropped_flush");
      "stop_early_tlast": scenario_stop("early_tlast");
      "stop_run_later": scenario_stop("run_later");
      "stop_stale_end": scenario_stop("stale_end");
      "stop_stale_clear": scenario_stop("stale_clear");
      "stop_blip": scenario_stop("blip");
      "stop_stream": scenario_stop("stream");
      "stop_first_dropped": scenario_stop("first_dropped");
      "stop_first_dropped_clear": scenario_stop("first_dropped_clear");
      "stop_first_ahead": scenario_stop("first_ahead");
      "stop_first_ahead_clear": scenario_stop("first_ahead_clear");
      "stop_first_ahead_push": scenario_stop("first_ahead_push");
      "stop_timeout": scenario_stop_timeout();
      "forget_cut": scenario_forget_cut();
      "forget_six": scenario_forget_six();
      "restart_far": scenario_restart_far();
      "stale_end_six": scenario_stale_end('{131});
      "stale_end_boundary": scenario_stale_end('{128, 129, 255});
      "reset": scenario_reset(4);
      "flush": scenario_flush(6);
      // Every hit word with bad parity, 8,200 per layer, so DROPPED saturates
      "dropped_saturate": begin
        base_tag = $urandom();
        for (int i = 0; i < events; i++) begin
          Event ev;
          ev = make_event(i, tag_of(i), `TAK_M0_RESET, `TAK_M1_RESET, 0, 100, 0, 8200);
          compute(ev);
          enqueue(ev);
        end
        wait_idle(300000);
      end
      "throughput": begin
        release_min = 1;
        release_max = 3;
        for (int l = 0; l < LAYERS; l++) valid_pct[l] = 100;
        base_tag = $urandom();
        plain_events(0, events, 64);
        wait_idle(300000);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (20) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d events never came out", expected.size()));
    if (!idle) fail("not idle at the end");
    $display("events %0d seen, %0d checked, %0d hits, %0d idle drops, %0d commits taken",
             events_seen, events_checked, hits_seen, idle_drop_total, commits_taken);
    begin
      int flag_count[8];
      foreach (flag_count[f]) flag_count[f] = 0;
      foreach (flags_seen[i]) for (int f = 0; f < 8; f++) flag_count[f] += flags_seen[i][f];
      $display(
          "events flagged: parity %0d, ahead %0d, bad %0d, behind %0d, timeout %0d, cap %0d, upstream %0d, join %0d",
          flag_count[0], flag_count[1], flag_count[2], flag_count[3], flag_count[4], flag_count[5],
          flag_count[6], flag_count[7]);
    end
    if (last_trl_cycle > first_hdr_cycle && first_hdr_cycle >= 0) begin
      real rate;
      rate = real'(hits_seen) / real'(last_trl_cycle - first_hdr_cycle);
      $display("throughput: %0.3f hits per cycle over %0d cycles, %0.3f per hit cycle", rate,
               last_trl_cycle - first_hdr_cycle, real'(hits_seen) / real'(hit_cycles));
      if (rate * 1000 < throughput_min) fail("throughput below its target");
    end
    $display("expected tag compared with the model in %0d cycles", tag_checks);
    if (tag_checks == 0) fail("expected tag never compared");
    if (errors == 0 && events_checked > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
