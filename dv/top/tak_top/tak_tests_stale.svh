// A stop that meets a layer whose newest end-event tag the expected tag has left far behind

  // Track words, logged only in these runs
  bit         stale_logging = 0;
  bit [255:0] stale_track_log[$];

  always @(posedge clk)
    if (stale_logging && rst_n && m_track_tvalid && track_ready && !m_track_tdata[255])
      stale_track_log.push_back(m_track_tdata);

  // Event U on every layer from one pattern, one hit a layer and two on
  // layer 6. No identical pattern lies below it, so the road warrior keeps
  // its road.
  function automatic tak_event stale_event(bit [7:0] tag, output int address);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      tak_event ev = new(tag);
      bit usable = 1;
      if (gen.sparse && tables.used.size() > 0) address = tables.used[urange(0, tables.used.size() - 1)];
      else address = urange(0, PATTERNS - 1);
      if (tables.pattern[address] == 0) continue;
      for (int a = 0; a < address; a++) if (tables.pattern[a] == tables.pattern[address]) usable = 0;
      if (!usable) continue;
      gen.plant(ev, address, 8'hBF, 1, 1, 16'h0);
      gen.plant(ev, address, 8'h40, 2, 2, 16'h0);
      for (int l = 0; l < 8; l++) if (ev.hits[l].size() == 0) usable = 0;
      if (usable) return ev;
    end
    return null;
  endfunction

  // Every track of the planted road is a full 8-layer track
  function automatic void expect_full_tracks(int track_mark, bit [7:0] tag, int address, string what);
    int found = 0;
    for (int i = track_mark; i < stale_track_log.size(); i++) begin
      bit [255:0] track = stale_track_log[i];
      if (track[`TAK_TK_TAG] != tag || int'(track[`TAK_TK_ROAD]) != address) continue;
      found++;
      if (track[`TAK_TK_BITMAP] != 8'hFF || track[`TAK_TK_RESTORED] != 0 || track[`TAK_TK_MISSING] != 0 ||
          track[`TAK_TK_MAJORITY])
        sb.error($sformatf("%s: event %0d has a track that is not 8 of 8: %s", what, tag, sb.track_fields(track)));
    end
    if (found == 0) sb.error($sformatf("%s: event %0d has no track of road %0d", what, tag, address));
  endfunction

  // ------------------------------------------------------------------
  // Stale end-event tag on layer 6. With run clear, layer 6 sends the
  // first hit word of T-1, an idle drop. A 6-layer set is committed for T
  // and run is set, and layer 6 sends the rest of T-1, dropped as a join
  // drop of T, so its port holds tag T-1 while it is out of push mode.
  // Layers 0 to 5 then send T to T+n-1 without layers 6 and 7, and an
  // 8-layer event U = T+n follows on every layer but 6. Run is cleared
  // five cycles after its last word, so S is U, and layer 6 sends U twenty
  // cycles after the clear. T-1 lies n+1 tags before U, so from n = 128
  // on it reads as at or after U if it is never dropped. U must wait for
  // layer 6 and come out whole.
  // ------------------------------------------------------------------
  task automatic stale_round(int round, int count, bit wrap, int timeout);
    tak_event previous;
    tak_event last;
    bit [7:0] start = wrap ? 8'(urange(256 - count, 255)) : 8'(urange(0, 255));
    bit [7:0] final_tag = start + 8'(count);
    bit [8:0] join_drop = 9'h1 << `TAK_F_JOIN_DROP;
    bit [8:0] flags;
    bit [31:0] idle_before;
    int address;
    int mark;
    int mon_mark;
    int track_mark;
    int limit = 20000 + 3 * timeout;
    longint effect;
    string what = $sformatf("round %0d, %0d 6-layer events from %0d, U %0d, layer 6 holds %0d, %0d tags before U",
                            round, count, start, final_tag, 8'(start - 8'd1), count + 1);

    // Port reset, tables and timeout, run clear
    port_reset(8);
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, timeout);
    read_idle_drops(idle_before);
    mark = end_log.size();
    mon_mark = mon_end_log.size();

    // First hit word of T-1 on layer 6, an idle drop
    previous = new(start - 8'd1);
    repeat (3) gen.add_noise(previous, 6);
    queue_words(previous, 6, 0, 1, cycle + 5);
    stop_wait_sent(what);
    clocks(5);

    // 6-layer set for T, run, and the rest of T-1 dropped as a join drop
    commit(mode0(5, 8'h0, 0, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, start);
    set_run(1);
    queue_words(previous, 6, 1, layer_words(previous, 6), cycle + 5);
    stop_wait_sent(what);
    clocks(20);

    // T to T+n-1 on layers 0 to 5
    for (int i = 0; i < count; i++) begin
      tak_event ev = new(start + 8'(i));
      for (int l = 0; l < 6; l++) gen.add_noise(ev, l);
      ev.skip[6] = 1;
      ev.skip[7] = 1;
      send_next(ev);
    end
    stop_wait_sent(what, 20000 + 100 * count);
    stop_wait_ends(mark, mon_mark, start, count, 20000 + 100 * count, what);
    expect_ingress_flags(mark, start, join_drop, 0, 6, layer_words(previous, 6) - 1, what, flags);
    for (int i = 1; i < count; i++) expect_ingress_flags(mark, start + 8'(i), 0, 0, 6, 0, what, flags);

    // U on every layer but 6 with eight layers, then the clear
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, final_tag);
    last = stale_event(final_tag, address);
    if (last == null) stop_fail($sformatf("%s: no pattern gives hits on every layer", what));
    mark = end_log.size();
    mon_mark = mon_end_log.size();
    track_mark = stale_track_log.size();
    only_layer(last, 6, 0);
    send_next(last, cycle + 5);
    stop_wait_sent(what);
    clocks(5);
    set_run(0);
    effect = response_cycle;

    // Layer 6's U after the clear
    only_layer(last, 6, 1);
    send(last, effect + 20);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, final_tag, 1, limit, what);

    for (int l = 0; l < 8; l++) last.skip[l] = 0;
    expect_whole(mark, mon_mark, last, what);
    expect_full_tracks(track_mark, final_tag, address, what);
    expect_hit_idle_drops(idle_before, 1, what);
    drain_or_end(what);
    check_counters(what);
    expect_stopped(what);
    $display("%s: road %0d, run cleared at %0d, layer 6 from %0d", what, address, effect, effect + 20);
  endtask

  task automatic test_stale_end_six(); /*verilator no_inline_task*/
    int timeout = 0;
    int counts[$] = '{130};
    bit sweep = $test$plusargs("sweep");
    void'($value$plusargs("timeout=%d", timeout));
    if (sweep) counts = '{127, 128, 129, 130, 200, 255};
    max_cycles = 100000 + counts.size() * (80000 + 3 * timeout);
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    stale_logging = 1;
    foreach (counts[r]) stale_round(r, counts[r], sweep, timeout);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  function automatic bit stale_test(string name);
    return name == "stale_end_six";
  endfunction

  task automatic run_stale_test(string name);
    test_stale_end_six();
  endtask
