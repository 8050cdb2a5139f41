// A stop at a tag that a silent layer's last pushed tlast repeats modulo 256

  localparam int PUSH_JOIN_COUNTER = 10 + `TAK_F_JOIN_DROP;

  // ------------------------------------------------------------------
  // Every layer sends X - 1 and X, so layer 6 pushes the tlast of X and
  // waits at its boundary in push mode. Layers 0 to 5 then send the
  // six-layer events X + 1 to S - 1, with S = X + silent, and every layer
  // but 6 sends the eight-layer event S. Run is cleared once those words
  // are in, and layer 6 sends S twenty cycles after the clear. The tlast
  // of X was passed long before S came round, so layer 6 is still in push
  // mode at the clear and S must come out whole with its hits. A silent
  // count of 256 or 512 puts X and S on the same tag modulo 256.
  // ------------------------------------------------------------------
  task automatic push256_round(int round, int silent, bit reset, int timeout);
    tak_event ev;
    tak_event last;
    bit [31:0] idle_before;
    bit [31:0] join_before;
    bit [31:0] join_after;
    bit [31:0] sticky;
    bit [7:0] first;
    bit [7:0] held;
    bit [7:0] stop_tag;
    int address;
    int mark;
    int mon_mark;
    int track_mark;
    int limit = 20000 + 3 * timeout;
    int errors = sb.errors;
    longint effect;
    string what;

    // S is kept off 255, so that E read as 0 after the stop can only mean forgotten
    do first = 8'(urange(0, 255)); while (8'(first + 8'd1 + 8'(silent)) == 8'd255);
    held = first + 8'd1;
    stop_tag = held + 8'(silent);
    what = $sformatf("round %0d, layer 6 pushes the tlast of %0d, silent for %0d events, S %0d", round, held, silent,
                     stop_tag);
    path_tags.delete();
    path_flags.delete();
    path_hits.delete();
    path_dropped.delete();
    path_layers.delete();

    if (reset) path_setup(first, timeout, 1);
    else path_commit(first, 1);
    set_run(1);
    read_idle_drops(idle_before);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * PUSH_JOIN_COUNTER), join_before);
    mark = end_log.size();
    mon_mark = mon_end_log.size();
    track_mark = stale_track_log.size();

    // X - 1 and X on every layer
    for (int i = 0; i < 2; i++) begin
      ev = path_full(first + 8'(i));
      path_send(ev, 1);
      path_expect(ev, 1, -1, 0, 0);
    end

    // X + 1 to S - 1 on layers 0 to 5
    for (int i = 1; i < silent; i++) begin
      ev = path_filler(held + 8'(i));
      ev.skip[6] = 1;
      ev.skip[7] = 1;
      path_send(ev, 0);
      path_expect(ev, 0, -1, 0, 0);
      path_throttle(mark, what);
    end

    // S on every layer but 6 once S - 1 has ended. The eight-layer commit
    // for S waits as well, since an earlier event of the same tag would
    // take it.
    path_wait_ends(mark, mon_mark, 20000 + 1000 * PATH_AHEAD, what);
    last = stale_event(stop_tag, address);
    if (last == null) stop_fail($sformatf("%s: no pattern gives hits on every layer", what));
    only_layer(last, 6, 0);
    path_send(last, 1, cycle + 5);
    stop_wait_sent(what);
    path_wait_expected(stop_tag, what);
    clocks(5);
    set_run(0);
    effect = response_cycle;

    // Layer 6's S after the clear
    only_layer(last, 6, 1);
    send(last, effect + 20);
    for (int l = 0; l < 8; l++) last.skip[l] = 0;
    path_expect(last, 1, -1, 0, 0);
    stop_wait_sent(what);
    path_wait_ends(mark, mon_mark, limit, what);
    path_check(mark, mon_mark, what);
    expect_full_tracks(track_mark, stop_tag, address, what);

    // Layer 6 pushed S, so nothing was dropped and nothing joined late
    expect_hit_idle_drops(idle_before, 0, what);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * PUSH_JOIN_COUNTER), join_after);
    if (join_after != join_before)
      sb.error($sformatf("%s: FLAG_%0d went from %0d to %0d, expected no JOIN_DROP", what, `TAK_F_JOIN_DROP,
                         join_before, join_after));
    reg_read(`TAK_R_STICKY, sticky);
    if (sticky[`TAK_F_JOIN_DROP]) sb.error($sformatf("%s: STICKY %08x has JOIN_DROP", what, sticky));

    drain_or_end(what);
    if (end_log.size() != mark + path_tags.size() || mon_end_log.size() != mon_mark + path_tags.size())
      sb.error($sformatf("%s: %0d end-event words and %0d m_mon end-event words after the drain, expected %0d", what,
                         end_log.size() - mark, mon_end_log.size() - mon_mark, path_tags.size()));
    check_counters(what);
    expect_stopped(what);
    $display("%s: %0d events checked, road %0d, run cleared at %0d, layer 6 from %0d", what, path_tags.size(),
             address, effect, effect + 20);
    if (sb.errors > errors) finish_test();
  endtask

  // Rounds joined by the forget after each stop. A round that fails ends
  // the run, since the model and the block have parted.
  task automatic test_stale_push(string name); /*verilator no_inline_task*/
    int counts[$];
    int silent = 256;
    int timeout = 0;
    longint budget = 100000;
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("silent=%d", silent));
    if (name == "stale_push_sweep") counts = '{254, 255, 256, 257, 512};
    else counts = '{silent};
    foreach (counts[r]) budget += 40000 + (counts[r] + 4) * 300 + 3 * timeout;
    max_cycles = budget;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    stale_logging = 1;
    foreach (counts[r]) push256_round(r, counts[r], r == 0, timeout);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  function automatic bit push256_test(string name);
    return name == "stale_push_six" || name == "stale_push_sweep";
  endfunction
