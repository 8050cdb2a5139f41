// Timeout cut tags and remembered 6-layer events after the expected tag is forgotten

  localparam int FORGET_EVENTS = 4;
  localparam int FORGET_TIMEOUT = 300;

  function automatic bit [31:0] forget_mode0(bit eight);
    return mode0(eight ? 7 : 5, 8'h0, eight, 1, 1, 1, 16, 0);
  endfunction

  // Every layer has hits, so that a layer lost in the new run shows in HITS
  function automatic tak_event forget_event(bit [7:0] tag);
    tak_event ev = gen.random_event(tag, urange(1, 3), shadow1[15:0]);
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 2) gen.add_noise(ev, l);
    ev.word_gap_percent = 5;
    ev.word_gap_max = 4;
    return ev;
  endfunction

  // Port reset, tables, timeout and a by-tag commit for the first event
  task automatic forget_setup(bit eight, int timeout, bit [7:0] first); /*verilator no_inline_task*/
    port_reset(8);
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, timeout);
    commit(forget_mode0(eight), mode1(16'h0, 256), 1, first);
    set_run(1);
  endtask

  // New run at U with eight layers, committed by tag: every layer sends U
  // to U+3 and each event must come out whole, with the commit's generation
  task automatic forget_restart(bit [7:0] start, string what); /*verilator no_inline_task*/
    tak_event events[$];
    bit [31:0] status;
    bit [31:0] commit_value;
    bit [7:0] generation;
    bit [255:0] word;
    int mark;
    int mon_mark;

    stop_wait_no_commit(what);
    commit(forget_mode0(1), mode1(16'h0, 256), 1, start);
    reg_read(`TAK_R_STATUS, status);
    generation = status[23:16];
    mark = end_log.size();
    mon_mark = mon_end_log.size();
    set_run(1);

    for (int i = 0; i < FORGET_EVENTS; i++) begin
      tak_event ev = forget_event(start + 8'(i));
      if (i == 0) foreach (ev.start_gap[l]) ev.start_gap[l] = urange(0, 40);
      events.push_back(ev);
      send_next(ev);
    end
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, start, FORGET_EVENTS, 20000, what);
    drain_or_end(what);

    foreach (events[i]) expect_whole(mark, mon_mark, events[i], {what, ", new run"});
    if (find_end(mark, start, word) && word[`TAK_EE_GEN] != generation)
      sb.error($sformatf("%s: event %0d has generation %0d, the by-tag commit has %0d", what, start,
                         word[`TAK_EE_GEN], generation));
    reg_read(`TAK_R_COMMIT, commit_value);
    if (!commit_value[10] || commit_value[31:24] != start)
      sb.error($sformatf("%s: COMMIT %08x, expected taken by event %0d", what, commit_value, start));
  endtask

  // ------------------------------------------------------------------
  // Cut tag. Every layer but k sends T to T+n-1 under eight layers, so the
  // timeout closes k in each of them and k keeps the cut tag T+n-1. Run is
  // cleared after the events have ended or at once after the last word,
  // while they still wait for the timeout. Once the stop has drained, the
  // new run starts at U, from T+n-3 to T+n-1, and its event T+n-1 must take
  // k's words as its own. With +late, k sends its words of T to T+n-1
  // between the forget and the restart, and they are idle drops.
  // ------------------------------------------------------------------
  task automatic forget_cut_round(int round, int layer, int count, int back, bit clear_early, bit late);
    tak_event events[$];
    bit [7:0] first = 8'(urange(0, 255));
    bit [7:0] newest = first + 8'(count - 1);
    bit [7:0] start = newest - 8'(back);
    bit [31:0] idle_before;
    bit [31:0] idle_after;
    bit [255:0] word;
    int late_words = 0;
    int mark;
    int mon_mark;
    string what = $sformatf("round %0d, layer %0d cut in events %0d to %0d, run cleared %0s, U %0d", round, layer,
                            first, newest, clear_early ? "at once" : "after the ends", start);

    if (late) what = {what, ", late words after the forget"};
    forget_setup(1, FORGET_TIMEOUT, first);
    read_idle_drops(idle_before);
    mark = end_log.size();
    mon_mark = mon_end_log.size();

    // Old run, k silent
    for (int i = 0; i < count; i++) begin
      tak_event ev = forget_event(first + 8'(i));
      ev.skip[layer] = 1;
      tak_model_timeout_after(layer, ev.tag, 0);
      events.push_back(ev);
      send_next(ev);
    end
    stop_wait_sent(what);
    if (!clear_early) stop_wait_ends(mark, mon_mark, first, count, 20000, what);
    set_run(0);
    stop_wait_ends(mark, mon_mark, first, count, 20000, what);
    drain_or_end(what);
    foreach (events[i])
      if (find_end(mark, events[i].tag, word) && !word[16 + `TAK_F_TIMEOUT])
        sb.error($sformatf("%s: event %0d ended without TIMEOUT: %s", what, events[i].tag, sb.end_fields(word)));
    expect_stopped(what);

    // Late words of the cut layer, new traffic while run is clear
    if (late) begin
      foreach (events[i]) begin
        send_late_layer(events[i], layer, cycle + urange(0, 30), 0);
        late_words += events[i].hits[layer].size() + 1;
      end
      stop_wait_sent(what);
      expect_stopped(what);
    end

    forget_restart(start, what);
    read_idle_drops(idle_after);
    if (idle_after - idle_before != 32'(late_words))
      sb.error($sformatf("%s: IDLE_DROPS went from %0d to %0d, expected %0d more", what, idle_before, idle_after,
                         late_words));
    check_counters(what);
    $display("%s: new run checked, %0d idle drops", what, late_words);
  endtask

  // Layer and (n, U) step together, 8 and 9 of them, so 72 rounds take
  // every layer with every n from 1 to 3 and U from T+n-1 down to T+n-3
  task automatic test_forget_cut(); /*verilator no_inline_task*/
    int rounds = 72;
    bit late = $test$plusargs("late");
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 100000 + rounds * 40000;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    for (int round = 0; round < rounds; round++) begin
      int pick = round % 9;
      forget_cut_round(round, round % 8, pick / 3 + 1, pick % 3, (round / 9) % 2 == 1, late);
    end
  endtask

  // ------------------------------------------------------------------
  // 6-layer range. Layers 0 to 5 send T to T+n-1 under six layers, so
  // layers 6 and 7 remember those events. After the stop has drained, 6
  // and 7 send their words of T to T+n-1, which are idle drops, and the new
  // run starts with eight layers at U inside T to T+n-1. Its events must
  // take the words of 6 and 7.
  // ------------------------------------------------------------------
  task automatic forget_six_round(int round, int count, int offset);
    tak_event events[$];
    bit [7:0] first = 8'(urange(0, 255));
    bit [7:0] start = first + 8'(offset);
    bit [31:0] idle_before;
    bit [31:0] idle_after;
    int late_words = 0;
    int mark;
    int mon_mark;
    string what = $sformatf("round %0d, 6-layer events %0d to %0d, U %0d", round, first, first + 8'(count - 1),
                            start);

    forget_setup(0, 0, first);
    mark = end_log.size();
    mon_mark = mon_end_log.size();

    // Old run, 6 and 7 silent
    for (int i = 0; i < count; i++) begin
      tak_event ev = forget_event(first + 8'(i));
      ev.skip[6] = 1;
      ev.skip[7] = 1;
      events.push_back(ev);
      send_next(ev);
    end
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, first, count, 20000, what);
    clocks(urange(1, 20));
    set_run(0);
    drain_or_end(what);
    expect_stopped(what);

    // Their words after the forget
    read_idle_drops(idle_before);
    for (int l = 6; l < 8; l++)
      foreach (events[i]) begin
        send_late_layer(events[i], l, cycle + urange(0, 30), 0);
        late_words += events[i].hits[l].size() + 1;
      end
    stop_wait_sent(what);
    clocks(20);
    read_idle_drops(idle_after);
    if (idle_after - idle_before != 32'(late_words))
      sb.error($sformatf("%s: IDLE_DROPS went from %0d to %0d after the words of layers 6 and 7, expected %0d more",
                         what, idle_before, idle_after, late_words));
    expect_stopped(what);

    forget_restart(start, what);
    check_counters(what);
    $display("%s: new run checked, %0d idle drops", what, late_words);
  endtask

  // Two passes of n from 2 to 5 with U from T to T+n-1, at random T
  task automatic test_forget_six(); /*verilator no_inline_task*/
    int round = 0;
    max_cycles = 100000 + 28 * 40000;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    repeat (2)
      for (int count = 2; count <= 5; count++)
        for (int offset = 0; offset < count; offset++) forget_six_round(round++, count, offset);
  endtask

  function automatic bit forget_test(string name);
    return name == "forget_cut" || name == "forget_six";
  endfunction

  task automatic run_forget_test(string name);
    if (name == "forget_cut") test_forget_cut();
    else test_forget_six();
  endtask
