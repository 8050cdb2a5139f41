  // Timeout cuts under skew and near flushes, and STATUS reads that meet a load packet

  // ------------------------------------------------------------------
  // Held cuts. The cut layer sends the first words of its event and holds
  // the rest until STATUS shows that the event has ended. The event can
  // only end by the timeout on that layer, so the cut falls after exactly
  // those words however long the event waits behind others.
  // ------------------------------------------------------------------
  localparam longint CUT_HELD = 64'h4000_0000_0000_0000;

  bit     cut_busy = 0;
  int     held_layer;
  bit [7:0] held_first;
  bit [7:0] held_last;
  bit     held_slow;
  int     cut_rounds = 0;
  int     cut_doubles = 0;
  int     cut_queued = 0;
  bit [7:0] last_end_tag = 0;
  bit     any_end_tag = 0;

  int     flag_ends[32];

  always @(posedge clk)
    if (rst_n && m_track_tvalid && m_track_tready && m_track_tlast && m_track_tdata[255]) begin
      last_end_tag = m_track_tdata[`TAK_EE_TAG];
      any_end_tag = 1;
      for (int f = 0; f < 32; f++) if (m_track_tdata[16 + f]) flag_ends[f]++;
    end

  function automatic void hold_cut(tak_event ev, int layer, int words);
    ev.cut_layer = layer;
    ev.cut_index = words;
    ev.cut_resume = CUT_HELD;
  endfunction

  function automatic void release_layer(int layer);
    foreach (hit_queue[layer][i])
      if (hit_queue[layer][i].not_before == CUT_HELD) hit_queue[layer][i].not_before = cycle;
  endfunction

  // STATUS[31:24] names the open event, or the next one when none is open,
  // so a tag 1 to 4 past the last cut event shows that it has ended
  task automatic wait_event_ended(bit [7:0] tag);
    bit [31:0] status;
    bit [7:0] past;
    do begin
      reg_read(`TAK_R_STATUS, status);
      past = status[31:24] - tag;
    end while (past < 1 || past > 4);
  endtask

  // Forked, so it takes the held cut from the variables above, which do
  // not change until it clears cut_busy
  task automatic release_after_end();
    int layer = held_layer;
    bit [7:0] first = held_first;
    bit [7:0] last = held_last;
    bit sinks_slowed = held_slow;
    int ahead;

    // Older events still to leave m_track once the cut event is all in
    for (int l = 0; l < 8; l++) while (l != layer && !tag_ended[l][first]) @(posedge clk);
    ahead = any_end_tag ? int'(8'(first - last_end_tag - 8'd1)) : int'(first);

    wait_event_ended(last);
    release_layer(layer);
    if (ahead > 0 && ahead < 128) cut_queued++;
    $display("cycle %0d: event %0d (to %0d) ended, layer %0d released, %0d older events were still to leave m_track when its words were in",
             cycle, first, last, layer, ahead < 128 ? ahead : 0);
    if (sinks_slowed) begin
      ready_pattern = '{READY_MIXED, READY_MIXED};
      draw_ready(0);
      draw_ready(1);
    end
    cut_busy = 0;
  endtask

  function automatic int cut_words(tak_event ev, int layer);
    int hits = ev.hits[layer].size();
    case (urange(0, 2))
      0: return 0;
      1: return hits;
      default: return hits > 1 ? urange(1, hits - 1) : hits;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Skewed layers with the timeout on. The events are those of
  // stress_skew, whose layers never reached a timeout of 4,000 cycles.
  // Every seventh event one layer is held after 0 to all of its hits, and
  // in a third of these the next event is held on the same layer from its
  // first word, so that the layer is cut twice before the late words of
  // the first cut come. Those words are then behind words of the event
  // after (TAG_BEHIND), and the late words of the second cut are dropped
  // without a flag. Every other cut slows both sinks to one beat in 20
  // cycles, so that the cut event waits behind older events.
  // ------------------------------------------------------------------
  task automatic test_stress_skew_cut(); /*verilator no_inline_task*/
    int events = 160;
    int timeout = 4000;
    longint start;
    tak_event ev;
    int double_layer = -1;
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("timeout=%d", timeout));
    max_cycles = 300000 + 9000 * events;
    random_tables(1);
    gen.noise_max = 20;
    gen.parity_error_permille = 3;
    ready_end_min = 50;
    ready_end_max = 600;
    ready_long_percent = 10;
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), timeout);
    start = cycle;
    for (int i = 0; i < events; i++) begin
      int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      int late = urange(2, 5);
      int step = urange(20, 140);
      ev = gen.random_event(next_tag, urange(0, 8), 16'h0);
      order.shuffle();
      if (chance(20)) for (int l = 0; l < 8; l++) repeat (urange(100, 200)) gen.add_noise(ev, l);
      for (int k = 0; k < 8; k++) begin
        int l = order[k];
        if (i % 4 == 3) ev.start_gap[l] = k * step;
        else ev.start_gap[l] = k < 8 - late ? urange(0, 20) : urange(100, 700);
      end
      repeat (urange(0, 3)) ev.end_gap[urange(0, 7)] = urange(100, 600);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 6;
      while (cycle < start) @(posedge clk);

      if (double_layer >= 0) begin
        hold_cut(ev, double_layer, 0);
        held_last = ev.tag;
        fork
          release_after_end();
        join_none
        double_layer = -1;
      end else if (i >= 3 && i % 7 == 3 && i < events - 2) begin
        int layer = urange(0, 7);
        bit twice = chance(35);
        bit slow = cut_rounds % 2 == 1;
        while (cut_busy) @(posedge clk);
        cut_busy = 1;
        cut_rounds++;
        hold_cut(ev, layer, cut_words(ev, layer));
        held_layer = layer;
        held_first = ev.tag;
        held_last = ev.tag;
        held_slow = slow;
        $display("cycle %0d: event %0d held on layer %0d after %0d of %0d hits, next event held %0d, sinks slowed %0d",
                 cycle, ev.tag, layer, ev.cut_index, ev.hits[layer].size(), twice, slow);
        if (slow) begin
          ready_pattern = '{READY_SPARSE, READY_SPARSE};
          ready_period = '{20, 20};
        end
        if (twice) begin
          double_layer = layer;
          cut_doubles++;
        end else begin
          fork
            release_after_end();
          join_none
        end
      end
      send_next(ev);
      start += urange(100, 400);
    end
    while (cut_busy) @(posedge clk);
    stress_summary("stress_skew_cut");
    $display("stress_skew_cut: %0d held events, %0d of them followed by a second cut of the layer, %0d behind older events still in flight",
             cut_rounds, cut_doubles, cut_queued);
    if (cut_rounds == 0 || cut_doubles == 0 || cut_queued == 0)
      sb.error("no cut, no double cut or no cut behind older events was drawn");
    if (model_counter(10 + `TAK_F_TIMEOUT) < cut_rounds + cut_doubles)
      sb.error($sformatf("model counts %0d events with TIMEOUT for %0d planned cuts", model_counter(10 + `TAK_F_TIMEOUT),
                         cut_rounds + cut_doubles));
  endtask

  // ------------------------------------------------------------------
  // Flushes within two events of a cut, with the outputs running. The
  // rounds flush, in turn, while the late words of a cut are still held
  // (they follow the flush and are dropped at the port while the layer
  // joins, JOIN_DROP in the first event after it), right after the late
  // words were sent into the next event, right after they were sent with
  // no event behind the cut (their drop count then waits for the next
  // event started, and the flush must discard it), and just before an
  // event that is cut. Every second flush, in a pattern that meets every
  // kind, also clears the counters in the same CTRL write. The outputs are
  // compared with the model as a prefix around each flush, and every
  // counter is read against the model after each round.
  // ------------------------------------------------------------------
  task automatic flush_cut_traffic(bit clear);
    bit [31:0] status;
    bit [31:0] commit_value;
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    flush_prefix = 1;
    reg_write(`TAK_R_CTRL, {29'h0, clear, 1'b1, tb_run});
    wait_flush_done();
    while (m_track_tvalid || m_mon_tvalid) @(posedge clk);
    clocks(2);
    flush_prefix = 0;
    sb.flush_done();
    reg_read(`TAK_R_STATUS, status);
    reg_read(`TAK_R_COMMIT, commit_value);
    sb.flush_sync(status[15:8], commit_value);

    // Lanes inside an event send its rest, which the ports drop while the
    // layers join, and the queued events are dropped
    for (int l = 0; l < 8; l++) begin
      lane_budget[l] = 0;
      if (lane_in_event[l])
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            lane_budget[l] = i + 1;
            break;
          end
    end
    hit_hold = 0;
    while (lane_budget.or() != 0 || hit_valid.or() != 0) @(posedge clk);
    foreach (hit_queue[l]) hit_queue[l].delete();
    clocks(30);
    lane_budget = '{default: -1};
  endtask

  task automatic test_stress_cut_flush(); /*verilator no_inline_task*/
    int rounds = 32;
    int timeout = 1000;
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 200000 + 40000 * rounds;
    random_tables(1);
    gen.parity_error_permille = 3;
    gen.upstream_percent = 2;
    stress_start(READY_MIXED);
    // The flushes empty the input FIFOs, which the readiness bound does not follow
    hit_ready_check = 0;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), timeout);
    random_events(3, 6, 0, 40);
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 4;
      bit clear = ((round / 4) + round) % 2 == 1;
      int layer = urange(0, 7);
      tak_event cut = gen.random_event(next_tag, urange(1, 6), 16'h0);
      string name = $sformatf("round %0d", round);
      string moments[3] = '{"while the late words are held", "after the late words went into the next event",
                            "after the late words went with no event behind"};

      // Cut first, then flush
      if (kind < 3) begin
        while (cut.hits[layer].size() == 0) gen.add_noise(cut, layer);
        hold_cut(cut, layer, urange(1, cut.hits[layer].size()));
        $display("%s: event %0d held on layer %0d after %0d of %0d hits, flush (clear %0d) %0s", name, cut.tag, layer,
                 cut.cut_index, cut.hits[layer].size(), clear, moments[kind]);
        send_next(cut);
        if (kind < 2) random_events(2, 6, 0, 20);
        wait_event_ended(cut.tag);
        if (kind == 1) begin
          release_layer(layer);
          clocks(urange(0, 150));
        end else if (kind == 2) begin
          release_layer(layer);
          wait_sent();
          clocks(urange(0, 20));
        end else clocks(urange(0, 60));
        hit_hold = 1;
        release_layer(layer);
        flush_cut_traffic(clear);
        random_events(3, 6, 0, 20);
      end else begin

        // Flush, then cut the first or second event after it
        bit second = chance(50);
        random_events(2, 6, 0, 20);
        clocks(urange(0, 200));
        flush_cut_traffic(clear);
        if (second) random_events(1, 6, 0, 20);
        cut = gen.random_event(next_tag, urange(1, 6), 16'h0);
        hold_cut(cut, layer, cut_words(cut, layer));
        $display("%s: flush (clear %0d), then event %0d held on layer %0d after %0d of %0d hits", name, clear,
                 cut.tag, layer, cut.cut_index, cut.hits[layer].size());
        send_next(cut);
        random_events(2, 6, 0, 20);
        wait_event_ended(cut.tag);
        release_layer(layer);
        random_events(2, 6, 0, 20);
      end
      ready_pattern = '{READY_FREE, READY_FREE};
      wait_drained(100);
      check_counters(name);
      ready_pattern = '{READY_MIXED, READY_MIXED};
    end
    stress_summary("stress_cut_flush");
    $display("stress_cut_flush: end-event words with TIMEOUT %0d, JOIN_DROP %0d, FLUSHED %0d", flag_ends[`TAK_F_TIMEOUT],
             flag_ends[`TAK_F_JOIN_DROP], flag_ends[`TAK_F_FLUSHED]);
    if (flag_ends[`TAK_F_TIMEOUT] == 0 || flag_ends[`TAK_F_JOIN_DROP] == 0)
      sb.error("no end-event word with TIMEOUT or JOIN_DROP was sent");
  endtask

  // ------------------------------------------------------------------
  // STATUS[3] read in the cycle a load packet opens or closes. A packet
  // is open from its accepted header to its accepted tlast, and a read in
  // the cycle of the change returns the value before it, so a read taken
  // at cycle a sees the packet open exactly when header < a <= tlast. The
  // read is placed by forcing the master's arvalid, and judged by the
  // cycles measured.
  // ------------------------------------------------------------------
  longint load_header_cycle = -1;
  longint load_tlast_cycle = -1;
  bit     load_open = 0;

  always @(posedge clk)
    if (!rst_n) load_open = 0;
    else if (load_valid && s_load_tready) begin
      if (!load_open) load_header_cycle = cycle;
      load_open = !load_last;
      if (load_last) load_tlast_cycle = cycle;
    end

  task automatic test_meet_status_load(); /*verilator no_inline_task*/
    int at_header[int];
    int at_tlast[int];
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1000);
    random_events(3, 4, 0, 20);
    wait_drained(50);
    set_run_quiet(0);
    for (int round = 0; round < 56; round++) begin
      bit on_tlast = round % 2 == 1;
      int offset = (round / 2) % 7 - 3;
      int count = urange(1, 6);
      int address = urange(0, PATTERNS - count);
      int aim;
      int push_at;
      int force_at;
      int id;
      bit [31:0] status;
      load_beat_t beats[$];
      longint read_cycle;
      bit open;

      tables.pack_sectors(beats, address, count);
      aim = (on_tlast ? beats.size() - 1 : 0) + 1 + offset;
      push_at = aim < 0 ? -aim : 0;
      force_at = push_at + aim;
      while (axi_queue.size() > 0 || axi_state != AXI_IDLE || load_valid || load_queue.size() > 0) @(posedge clk);
      force axi_arvalid = 1'b0;
      id = axi_submit(0, `TAK_R_STATUS, 0);
      do @(negedge clk); while (axi_state != AXI_READ);
      for (int step = 0; step <= push_at || step <= force_at; step++) begin
        if (step == push_at) foreach (beats[i]) load_queue.push_back(beats[i]);
        if (step == force_at) force axi_arvalid = 1'b1;
        @(negedge clk);
        if (axi_accept_cycle.exists(id)) force axi_arvalid = 1'b0;
      end
      while (!axi_accept_cycle.exists(id)) @(negedge clk);
      force axi_arvalid = 1'b0;
      axi_wait(id);
      release axi_arvalid;
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      clocks(2);

      status = axi_result[id];
      read_cycle = axi_accept_cycle[id];
      open = read_cycle > load_header_cycle && read_cycle <= load_tlast_cycle;
      at_header[int'(read_cycle - load_header_cycle)]++;
      at_tlast[int'(read_cycle - load_tlast_cycle)]++;
      if (status[3] != open)
        sb.error($sformatf("round %0d: STATUS %08x read at cycle %0d, packet header taken at %0d and tlast at %0d, expected the packet %0s",
                           round, status, read_cycle, load_header_cycle, load_tlast_cycle, open ? "open" : "closed"));
    end
    $display("meet_status_load: reads at header offsets %p, at tlast offsets %p", at_header, at_tlast);
    if (!at_header.exists(0) || !at_header.exists(1) || !at_tlast.exists(0) || !at_tlast.exists(1))
      sb.error("no read was taken in the cycle of a header or tlast or in the cycle after it");
    set_run_quiet(1);
    random_events(3, 4, 0, 20);
  endtask

  function automatic bit stress2_test(string name);
    return name == "stress_skew_cut" || name == "stress_cut_flush" || name == "meet_status_load";
  endfunction

  task automatic run_stress2_test(string name);
    case (name)
      "stress_skew_cut": test_stress_skew_cut();
      "stress_cut_flush": test_stress_cut_flush();
      default: test_meet_status_load();
    endcase
  endtask
