  // m_track runs that fill the fitter's output store and release it in awkward cycles

  // ------------------------------------------------------------------
  // m_track sink. It decides at the falling edge, so the ready of the next
  // cycle is fixed before the rising edge that samples it. A queued plan
  // wins over the mode.
  // ------------------------------------------------------------------
  localparam int SINK_FREE = 0;
  localparam int SINK_HOLD = 1;
  localparam int SINK_FIRST = 2;
  localparam int SINK_AFTER = 3;
  localparam int SINK_COUNT = 4;
  localparam int SINK_JUDGE = 5;

  int sink_mode = SINK_FREE;
  int sink_release = 0;
  int sink_words = 0;
  bit sink_plan[$];

  // SINK_JUDGE: every word found on the port while stalled is held for a
  // stall drawn by its kind, then ready stays high for a run of cycles
  int judge_wait = -1;
  int judge_run = 0;
  int judge_run_min = 1;
  int judge_run_max = 1;
  int judge_end_percent = 100;
  int judge_first_percent = 100;
  int judge_mid_percent = 3;
  int judge_long_min = 100;
  int judge_long_max = 300;
  int judge_short_max = 3;
  int judge_long_stalls = 0;

  function automatic int judge_stall();
    int percent = judge_mid_percent;
    if (m_track_tlast) percent = judge_end_percent;
    else if (track_open_words == 0) percent = judge_first_percent;
    if (chance(percent)) begin
      judge_long_stalls++;
      return urange(judge_long_min, judge_long_max);
    end
    return urange(0, judge_short_max);
  endfunction

  task automatic track_sink();
    forever begin
      @(negedge clk);
      if (sink_plan.size() > 0) track_hold = sink_plan.pop_front();
      else
        case (sink_mode)
          SINK_HOLD: track_hold = 1;
          SINK_FIRST: begin
            if (m_track_tvalid) sink_mode = SINK_COUNT;
            track_hold = 1;
          end
          SINK_AFTER: begin
            if (track_open_words >= sink_words) sink_mode = SINK_COUNT;
            track_hold = sink_mode == SINK_COUNT;
          end
          SINK_COUNT:
            if (sink_release > 0) begin
              sink_release--;
              track_hold = 1;
            end else begin
              sink_mode = SINK_FREE;
              track_hold = 0;
            end
          SINK_JUDGE:
            if (judge_run > 0) begin
              judge_run--;
              track_hold = judge_run == 0;
            end else if (!m_track_tvalid) track_hold = 1;
            else begin
              if (judge_wait < 0) judge_wait = judge_stall();
              if (judge_wait == 0) begin
                judge_wait = -1;
                judge_run = urange(judge_run_min, judge_run_max);
                track_hold = 0;
              end else begin
                judge_wait--;
                track_hold = 1;
              end
            end
          default: track_hold = 0;
        endcase
    end
  endtask

  function automatic void plan_cycles(int stalled, int ready);
    repeat (stalled) sink_plan.push_back(1'b1);
    repeat (ready) sink_plan.push_back(1'b0);
  endfunction

  function automatic void sink_judge(int run_min, int run_max);
    judge_run_min = run_min;
    judge_run_max = run_max;
    judge_wait = -1;
    judge_run = 0;
    sink_mode = SINK_JUDGE;
  endfunction

  // ------------------------------------------------------------------
  // s_hit readiness. The words accepted on a lane since its FIFO was last
  // emptied, less those of events whose end-event word has left, bound what
  // the FIFO holds. Below its 512 words tready must be high outside a
  // flush and the port reset.
  // ------------------------------------------------------------------
  localparam int INPUT_FIFO_WORDS = 512;

  bit     hit_ready_check = 0;
  bit     hit_ready_exempt = 0;
  longint lane_accepted[8];
  longint lane_popped[8];
  longint lane_tlast_mark[8][256];
  longint hit_ready_full = 0;
  longint track_ends_accepted = 0;
  longint idle_until = 0;
  longint track_idle = 0;
  bit     track_quiet_check = 0;
  longint track_quiet_valid = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_accepted = '{default: 0};
      lane_popped = '{default: 0};
    end else begin
      for (int l = 0; l < 8; l++) begin
        if (hit_ready_check && !hit_ready_exempt && !s_hit_tready[l]) begin
          if (lane_accepted[l] - lane_popped[l] < INPUT_FIFO_WORDS)
            sb.error($sformatf("cycle %0d: s_hit lane %0d tready low with at most %0d words in its FIFO", cycle, l,
                               lane_accepted[l] - lane_popped[l]));
          else hit_ready_full++;
        end
        if (hit_valid[l] && s_hit_tready[l]) begin
          lane_accepted[l]++;
          if (hit_last[l]) lane_tlast_mark[l][hit_tag[l]] = lane_accepted[l];
        end
      end
      if (track_ends_accepted < idle_until && track_ready && !m_track_tvalid) track_idle++;
      if (m_track_tvalid && track_ready) begin
        if (m_track_tlast) track_ends_accepted++;
        if (m_track_tlast && m_track_tdata[255] && !m_track_tdata[16 + `TAK_F_FLUSHED])
          for (int l = 0; l < 8; l++)
            if (lane_tlast_mark[l][m_track_tdata[`TAK_EE_TAG]] > lane_popped[l])
              lane_popped[l] = lane_tlast_mark[l][m_track_tdata[`TAK_EE_TAG]];
      end
      if (track_quiet_check && m_track_tvalid) track_quiet_valid++;
    end
  end

  // A flush empties every FIFO
  function automatic void lanes_emptied();
    for (int l = 0; l < 8; l++) lane_popped[l] = lane_accepted[l];
  endfunction

  function automatic bit lanes_started();
    for (int l = 0; l < 8; l++) if (lane_first_accept[l] < 0) return 0;
    return 1;
  endfunction

  // ------------------------------------------------------------------
  // Tables and events. Each pattern has superstrips of its own on every
  // layer, so an event fires exactly the roads planted in it.
  // ------------------------------------------------------------------
  int track_address[8] = '{5, 40, 77, 130, 222, 301, 400, 509};

  // Hits per layer of a road shape, giving 256, 81, 27, 128, 48, 9 and 1
  // combinations on eight layers. No shape exceeds 16 hits.
  int shape_hits[7][8] = '{
    '{2, 2, 2, 2, 2, 2, 2, 2},
    '{1, 1, 1, 1, 3, 3, 3, 3},
    '{1, 1, 1, 1, 1, 3, 3, 3},
    '{1, 2, 2, 2, 2, 2, 2, 2},
    '{1, 1, 1, 2, 2, 2, 2, 3},
    '{1, 1, 1, 1, 1, 1, 3, 3},
    '{1, 1, 1, 1, 1, 1, 1, 1}
  };

  int planned_combs = 0;
  longint planned_total = 0;

  function automatic void track_tables();
    tables.regular_modules(8);
    foreach (track_address[i])
      for (int l = 0; l < 8; l++)
        tables.pattern[track_address[i]][18 * l +: 16] = 16'(track_address[i] * 16 + l * 2 + 100);
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  // Threshold 6 with recovery: a road on eight layers is full, on seven a
  // majority road, and on six it fires but is unfit
  function automatic bit [31:0] track_mode0(bit monitor);
    return mode0(6, 8'h0, 1, 1, 1, monitor, 0, 0);
  endfunction

  // One road of a shape on the layers of the mask, returning its combinations
  function automatic int plant_road(tak_event ev, int address, int shape, bit [7:0] mask);
    int combs = 1;
    for (int l = 0; l < 8; l++)
      if (mask[l]) begin
        gen.plant(ev, address, 8'(1 << l), shape_hits[shape][l], shape_hits[shape][l], 0);
        combs *= shape_hits[shape][l];
      end
    return combs;
  endfunction

  function automatic bit [7:0] majority_mask();
    bit [7:0] mask = 8'hFF;
    mask[urange(0, 7)] = 1'b0;
    return mask;
  endfunction

  // One to three roads, the first a full road of 256 combinations, and a
  // one-combination road where needed to make the total odd or even
  function automatic tak_event heavy_event(bit [7:0] tag, bit odd, int roads = 0);
    tak_event ev = new(tag);
    int addresses[$];
    foreach (track_address[i]) addresses.push_back(track_address[i]);
    addresses.shuffle();
    if (roads == 0) roads = urange(1, 3);
    planned_combs = plant_road(ev, addresses[0], 0, 8'hFF);
    for (int r = 1; r < roads; r++)
      planned_combs += plant_road(ev, addresses[r], urange(0, 5), chance(20) ? majority_mask() : 8'hFF);
    if (planned_combs % 2 != int'(odd)) planned_combs += plant_road(ev, addresses[roads], 6, 8'hFF);
    for (int l = 0; l < 8; l++) repeat (urange(0, 2)) gen.add_noise(ev, l);
    ev.shuffle_hits();
    planned_total += planned_combs;
    return ev;
  endfunction

  // Events without tracks: no hit, noise alone, and a road on six layers
  // that fires and is unfit
  function automatic tak_event empty_event(bit [7:0] tag, int kind);
    tak_event ev = new(tag);
    case (kind % 3)
      1: for (int l = 0; l < 8; l++) repeat (urange(1, 4)) gen.add_noise(ev, l);
      2: begin
        bit [7:0] mask = majority_mask();
        mask[urange(0, 7)] = 1'b0;
        if (mask == 8'hFF || $countones(mask) == 7) mask = 8'h3F;
        void'(plant_road(ev, track_address[urange(0, 7)], urange(0, 6), mask));
      end
      default: ;
    endcase
    ev.shuffle_hits();
    return ev;
  endfunction

  // Heavy events with odd and even totals and trackless events in between
  task automatic send_mixed(int heavy, int empty_percent);
    for (int i = 0; i < heavy; i++) begin
      send_next(heavy_event(next_tag, i % 2 == 1));
      while (chance(empty_percent)) send_next(empty_event(next_tag, urange(0, 2)));
    end
  endtask

  task automatic wait_outputs();
    longint start = cycle;
    wait_sent();
    clocks(4);
    while (!sb.drained()) begin
      @(posedge clk);
      if (cycle > start + 200000) $fatal(1, "TEST FAILED: outputs not drained after %0d cycles", cycle - start);
    end
  endtask

  task automatic track_bring_up(bit monitor);
    track_tables();
    hit_ready_check = 1;
    fork
      track_sink();
    join_none
    bring_up(PATTERNS, track_mode0(monitor), mode1(16'h0, 256), 8000);

    // The first end-event word settles the bring-up commit
    send_next(heavy_event(next_tag, 1, 1));
    wait_outputs();
  endtask

  task automatic track_summary(string name);
    wait_outputs();
    $display("%s: %0d combinations planted, %0d m_track words, %0d long stalls judged, s_hit tready low in %0d lane-cycles with a FIFO possibly full",
             name, planned_total, sb.track_words, judge_long_stalls, hit_ready_full);
  endtask

  // ------------------------------------------------------------------
  // Release sweep. m_track is held from before an event, or from the k-th
  // word of its frame, and released a number of cycles later that steps by
  // one from event to event, so that some release meets the cycle in which
  // the store fills and every cycle around it. Every third step queues two
  // events, so the store also holds an event boundary. The cycles with
  // ready high and no beat between a release and the step's last end-event
  // word are printed but not judged, since no rate is specified there.
  // ------------------------------------------------------------------
  task automatic test_track_release(bit mid); /*verilator no_inline_task*/
    int steps = 320;
    void'($value$plusargs("steps=%d", steps));
    max_cycles = 100000 + 2500 * steps;
    track_bring_up(1);
    for (int step = 0; step < steps; step++) begin
      longint start;
      longint ends;
      wait_outputs();
      ends = track_ends_accepted + 1;
      sink_release = step;
      if (mid) begin
        sink_words = 1 + step % 9;
        sink_mode = SINK_AFTER;
      end else sink_mode = SINK_FIRST;
      send_next(heavy_event(next_tag, step % 2 == 1));
      if (step % 3 == 2) begin
        send_next(heavy_event(next_tag, step % 4 < 2));
        ends++;
      end
      start = cycle;
      while (sink_mode != SINK_FREE) begin
        @(posedge clk);
        if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_track never showed the event of step %0d", step);
      end
      idle_until = ends;
      start = cycle;
      while (track_ends_accepted < ends && cycle < start + 50000) @(posedge clk);
    end
    $display("m_track ready without a beat in %0d cycles after the releases", track_idle);
    track_summary(mid ? "track_release_mid" : "track_release_first");
  endtask

  // ------------------------------------------------------------------
  // tready toggling every cycle, in both phases, from a full store and from
  // the first word of a frame, and in the patterns 1 of 3 and 2 of 3
  // ------------------------------------------------------------------
  task automatic test_track_toggle(); /*verilator no_inline_task*/
    int stalled[6] = '{1, 1, 1, 2, 1, 1};
    int ready[6] = '{1, 1, 1, 1, 2, 1};
    int lead[6] = '{600, 601, 0, 500, 500, 700};
    max_cycles = 400000;
    track_bring_up(1);
    for (int round = 0; round < 6; round++) begin
      wait_outputs();
      plan_cycles(lead[round], 0);
      repeat (30000 / (stalled[round] + ready[round])) plan_cycles(stalled[round], ready[round]);
      if (round == 5) begin
        for (int i = 0; i < 12; i++) send_next(empty_event(next_tag, i));
        send_mixed(2, 60);
      end else send_mixed(3, 30);
      wait_outputs();
      sink_plan.delete();
    end
    track_summary("track_toggle");
  endtask

  // ------------------------------------------------------------------
  // tready high for exactly one cycle after a stall. The stall is long
  // before every end-event word, before the first track of a frame and
  // before a few tracks inside a frame, and short otherwise.
  // ------------------------------------------------------------------
  task automatic test_track_one_beat(); /*verilator no_inline_task*/
    int rounds = 6;
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 200000 + 60000 * rounds;
    track_bring_up(1);
    judge_end_percent = 100;
    judge_first_percent = 100;
    judge_mid_percent = 3;
    judge_long_min = 64;
    judge_long_max = 300;
    judge_short_max = 3;
    for (int round = 0; round < rounds; round++) begin
      wait_outputs();
      sink_judge(1, 1);
      send_mixed(3, 25);
      wait_outputs();
      sink_mode = SINK_FREE;
    end
    track_summary("track_one_beat");
  endtask

  // ------------------------------------------------------------------
  // Long stalls at event boundaries, holding the end-event word or the
  // first track of the next frame, and inside frames, between runs of
  // ready cycles. The events are queued back to back, so each long stall
  // fills the store with whatever follows.
  // ------------------------------------------------------------------
  task automatic test_track_long_stalls(); /*verilator no_inline_task*/
    int events = 24;
    void'($value$plusargs("events=%d", events));
    max_cycles = 200000 + 30000 * events;
    track_bring_up(1);
    judge_end_percent = 50;
    judge_first_percent = 50;
    judge_mid_percent = 4;
    judge_long_min = 200;
    judge_long_max = 1500;
    judge_short_max = 2;
    sink_judge(1, 48);
    for (int i = 0; i < events; i += 4) begin
      send_mixed(4, 20);
      while (queued_words() > 40) @(posedge clk);
    end

    // Second half with an odd combination cap and duplicate removal, so
    // that dedup drops some of what the store delivers
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 255, 6), mode1(16'h0, 256), 1, next_tag);
    for (int i = 0; i < events; i += 4) begin
      send_mixed(4, 20);
      while (queued_words() > 40) @(posedge clk);
    end
    wait_outputs();
    sink_mode = SINK_FREE;
    track_summary("track_long_stalls");
  endtask

  // ------------------------------------------------------------------
  // Runs of trackless events, so that the store holds end-event items
  // only, between heavy events, under a held m_track released all at once,
  // toggling, or one cycle at a time
  // ------------------------------------------------------------------
  task automatic test_track_empty_events(); /*verilator no_inline_task*/
    max_cycles = 600000;
    track_bring_up(1);
    judge_end_percent = 60;
    judge_first_percent = 60;
    judge_mid_percent = 2;
    judge_long_min = 30;
    judge_long_max = 200;
    judge_short_max = 1;
    for (int round = 0; round < 9; round++) begin
      int count = urange(8, 40);
      wait_outputs();
      case (round % 3)
        0: begin
          sink_release = urange(100, 2000);
          sink_mode = SINK_FIRST;
        end
        1: begin
          plan_cycles(urange(400, 800), 0);
          repeat (20000) plan_cycles(1, 1);
        end
        default: sink_judge(1, 1);
      endcase
      if (round % 2 == 1) send_next(heavy_event(next_tag, round % 4 == 1));
      for (int i = 0; i < count; i++) send_next(empty_event(next_tag, i + round));
      send_next(heavy_event(next_tag, round % 4 == 3));
      for (int i = 0; i < count / 2; i++) send_next(empty_event(next_tag, i));
      wait_outputs();
      sink_plan.delete();
      sink_mode = SINK_FREE;
    end
    track_summary("track_empty_events");
  endtask

  // ------------------------------------------------------------------
  // Shared by the flush and reset runs: two heavy events with m_track held
  // after some words of the first frame, long enough for the store to fill
  // up to comb. Every word is in by then.
  // ------------------------------------------------------------------
  task automatic fill_stalled(int words, int settle);
    longint start = cycle;
    sink_words = words;
    sink_release = 1 << 30;
    sink_mode = SINK_AFTER;
    send_next(heavy_event(next_tag, 1, 2));
    send_next(heavy_event(next_tag, 0, 2));
    while (sink_mode != SINK_COUNT) begin
      @(posedge clk);
      if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_track never reached word %0d of a frame", words);
    end
    clocks(settle);
    wait_sent();
    if (!m_track_tvalid || m_track_tlast || track_open_words == 0)
      sb.error($sformatf("m_track not stalled inside a frame before the store filled (%0d words of the frame sent)",
                         track_open_words));
  endtask

  // ------------------------------------------------------------------
  // Flush with m_track stalled inside a frame and the store full. The next
  // event is presented while the flush is busy, so every lane takes its
  // first word in the first cycle after the flush ends. m_mon is off, so
  // m_track alone keeps the flush busy, and the words on it must be a
  // prefix of the model's followed by the closing word.
  // ------------------------------------------------------------------
  task automatic test_track_flush_full(); /*verilator no_inline_task*/
    int words[8] = '{1, 2, 7, 40, 3, 1, 100, 5};
    int release_after[8] = '{0, 1, 2, 30, 300, 3, 0, 64};
    max_cycles = 400000;
    track_bring_up(0);
    for (int round = 0; round < 8; round++) begin
      longint taken_at_flush[8];
      longint start;
      longint first;
      int closed = sb.flushed_track_ends;
      int open;
      bit [31:0] status;

      fill_stalled(words[round], 600);
      open = track_open_words;

      // Flush, then the next event while it is busy
      hit_ready_exempt = 1;
      flush_prefix = 1;
      reg_write(`TAK_R_CTRL, 32'h3);
      lanes_emptied();
      taken_at_flush = lane_accepted;
      lane_first_accept = '{default: -1};
      send_next(heavy_event(next_tag, round % 2 == 0));
      clocks(release_after[round]);
      sink_mode = SINK_FREE;

      // The model is flushed once the closing word has been compared, which
      // is before the block can take a word again
      start = cycle;
      while (sb.flushed_track_ends == closed) begin
        @(negedge clk);
        if (cycle > start + 20000) $fatal(1, "TEST FAILED: no FLUSHED end-event word %0d cycles after the release", cycle - start);
      end
      for (int l = 0; l < 8; l++)
        if (lane_accepted[l] != taken_at_flush[l])
          sb.error($sformatf("s_hit lane %0d took %0d words before m_track closed its flushed frame", l,
                             lane_accepted[l] - taken_at_flush[l]));
      sb.flush_done();
      flush_prefix = 0;

      // The first cycle after the flush ends takes a word on every lane
      while (!lanes_started() && cycle < start + 20000) @(posedge clk);
      first = lane_first_accept[0];
      for (int l = 1; l < 8; l++)
        if (lane_first_accept[l] != first)
          sb.error($sformatf("after the flush lane %0d took its first word at cycle %0d, lane 0 at cycle %0d", l,
                             lane_first_accept[l], first));
      $display("round %0d: flush with %0d words of the frame sent, m_track released %0d cycles after the response, first words taken at cycle %0d",
               round, open, release_after[round], first);
      reg_read(`TAK_R_STATUS, status);
      if (status[2]) sb.error($sformatf("STATUS %08x: flush busy after the lanes took words", status));
      hit_ready_exempt = 0;
      wait_outputs();
      send_mixed(2, 30);
      wait_outputs();
    end
    track_summary("track_flush_full");
  endtask

  // ------------------------------------------------------------------
  // Port reset with m_track stalled inside a frame and the store full.
  // While rst_n is low every lane, s_load and the AXI4-Lite slave are
  // offered a transfer and m_track is ready, so each but s_load takes one at
  // the first edge with rst_n high, s_load once the copy walk has ended, and
  // m_track must stay idle until events run again.
  // ------------------------------------------------------------------
  task automatic test_track_reset_full(); /*verilator no_inline_task*/
    bit [31:0] m0 = track_mode0(1);
    bit [31:0] m1 = mode1(16'h0, 256);
    int words[5] = '{1, 9, 60, 2, 130};
    max_cycles = 600000;
    check_reset_ports = 1;
    track_bring_up(1);
    for (int round = 0; round < 5; round++) begin
      load_beat_t beats[$];
      tak_event ev;
      int id;
      bit [31:0] value = 32'd5000 + round;
      longint release_cycle;

      fill_stalled(words[round], 600);
      $display("round %0d: port reset with %0d words of the frame sent", round, track_open_words);
      reset_request = urange(3, 12);
      while (reset_left == 0) @(posedge clk);
      sink_mode = SINK_FREE;
      clocks(1);
      lane_first_accept = '{default: -1};
      load_first_accept = -1;
      id = axi_submit_pair(`TAK_R_TIMEOUT, value, `TAK_R_TIMEOUT);
      tables.pack_all(beats, PATTERNS);
      foreach (beats[i]) load_queue.push_back(beats[i]);
      ev = new(next_tag);
      for (int l = 0; l < 8; l++) repeat (urange(1, 3)) gen.add_noise(ev, l);
      send_next(ev);
      while (reset_left != 0) @(posedge clk);
      @(posedge clk);
      release_cycle = reset_release_cycle;
      track_quiet_valid = 0;
      track_quiet_check = 1;

      // Accepted at the first edge with rst_n high
      axi_wait(id);
      for (int l = 0; l < 8; l++)
        if (lane_first_accept[l] != release_cycle)
          sb.error($sformatf("s_hit lane %0d: first word after the reset taken at cycle %0d, reset ended at %0d", l,
                             lane_first_accept[l], release_cycle));
      if (axi_accept_cycle[id] != release_cycle)
        sb.error($sformatf("AXI4-Lite write after the reset taken at cycle %0d, reset ended at %0d", axi_accept_cycle[id],
                           release_cycle));
      if (axi_read_accept_cycle[id] <= axi_accept_cycle[id] && axi_result[id] != `TAK_TIMEOUT_RESET)
        sb.error($sformatf("TIMEOUT read with or before its write after the reset gives %08x", axi_result[id]));
      if (axi_read_accept_cycle[id] > axi_accept_cycle[id] && axi_result[id] != value)
        sb.error($sformatf("TIMEOUT read after its write after the reset gives %08x", axi_result[id]));
      check_walk(release_cycle, $sformatf("round %0d", round));
      check_load_after_walk(release_cycle, $sformatf("round %0d", round));

      // Tables back, nothing on m_track while run is clear, then traffic
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      wait_sent();
      clocks(40);
      check_registers("after the reset with m_track stalled");
      track_quiet_check = 0;
      if (track_quiet_valid != 0)
        sb.error($sformatf("m_track tvalid high in %0d cycles after the reset before any event", track_quiet_valid));
      commit(m0, m1, 0, 0);
      set_run_quiet(1);
      send_next(heavy_event(next_tag, 1, 1));
      wait_outputs();
      sink_judge(1, 20);
      send_mixed(3, 30);
      wait_outputs();
      sink_mode = SINK_FREE;
    end
    track_summary("track_reset_full");
  endtask

  function automatic bit track_test(string name);
    case (name)
      "track_release_first", "track_release_mid", "track_toggle", "track_one_beat", "track_long_stalls",
      "track_empty_events", "track_flush_full", "track_reset_full":
        return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_track_test(string name);
    case (name)
      "track_release_first": test_track_release(0);
      "track_release_mid": test_track_release(1);
      "track_toggle": test_track_toggle();
      "track_one_beat": test_track_one_beat();
      "track_long_stalls": test_track_long_stalls();
      "track_empty_events": test_track_empty_events();
      "track_flush_full": test_track_flush_full();
      "track_reset_full": test_track_reset_full();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
