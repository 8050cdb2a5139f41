// Stops with a layer that has not joined, restarts far from the last run's tags, and layers
// that meet a stop with a later word or with their words dropped at the port

  bit [31:0] mon_end_log[$];

  always @(posedge clk)
    if (rst_n && m_mon_tvalid && mon_ready && m_mon_tlast) mon_end_log.push_back(m_mon_tdata);

  function automatic bit find_mon_end(int mark, bit [7:0] tag, output bit [31:0] word);
    for (int i = mark; i < mon_end_log.size(); i++)
      if (mon_end_log[i][`TAK_ME_TAG] == tag) begin
        word = mon_end_log[i];
        return 1;
      end
    return 0;
  endfunction

  // Bounded waits. A block that hangs fails here with what it shows, and
  // the run ends, since the model and the block have parted.
  task automatic stop_fail(string what);
    bit [31:0] status;
    bit [31:0] idle_drops;
    reg_read(`TAK_R_STATUS, status);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), idle_drops);
    sb.error($sformatf("%s (STATUS %08x, IDLE_DROPS %0d, s_load_tready %0d, %0d m_track and %0d m_mon words expected)",
                       what, status, idle_drops, s_load_tready, tak_model_track_avail(), tak_model_mon_avail()));
    finish_test();
  endtask

  task automatic stop_wait_sent(string what, int limit = 20000);
    longint deadline = cycle + limit;
    while ((queued_words() > 0 || hit_valid.or() != 0) && cycle < deadline) @(posedge clk);
    if (queued_words() > 0 || hit_valid.or() != 0)
      stop_fail($sformatf("%s: hit words still queued after %0d cycles", what, limit));
  endtask

  task automatic stop_wait_ends(int mark, int mon_mark, bit [7:0] first, int count, int limit, string what);
    bit [255:0] word;
    bit [31:0] mon_word;
    longint deadline = cycle + limit;
    for (int i = 0; i < count; i++) begin
      bit [7:0] tag = first + 8'(i);
      while (!(find_end(mark, tag, word) && find_mon_end(mon_mark, tag, mon_word)) && cycle < deadline)
        @(posedge clk);
      if (!find_end(mark, tag, word))
        stop_fail($sformatf("%s: no end-event word of event %0d within %0d cycles", what, tag, limit));
      if (!find_mon_end(mon_mark, tag, mon_word))
        stop_fail($sformatf("%s: no m_mon end-event word of event %0d within %0d cycles", what, tag, limit));
    end
  endtask

  task automatic stop_wait_idle(string what, output bit [31:0] status);
    longint deadline = cycle + 20000;
    do reg_read(`TAK_R_STATUS, status); while ((!status[0] || status[2]) && cycle < deadline);
    if (!status[0] || status[2]) stop_fail($sformatf("%s: datapath not idle after 20000 cycles", what));
  endtask

  task automatic stop_wait_no_commit(string what);
    bit [31:0] status;
    longint deadline = cycle + 20000;
    do reg_read(`TAK_R_STATUS, status); while (status[1] && cycle < deadline);
    if (status[1]) stop_fail($sformatf("%s: commit still pending after 20000 cycles", what));
  endtask

  // Idle with run clear: s_load takes beats again and E is forgotten
  task automatic expect_stopped(string what);
    bit [31:0] status;
    longint deadline;
    stop_wait_idle(what, status);
    deadline = cycle + 40;
    while (!s_load_tready && cycle < deadline) @(posedge clk);
    if (!s_load_tready) sb.error($sformatf("%s: s_load_tready low with run clear and STATUS %08x", what, status));
    clocks(200);
    reg_read(`TAK_R_STATUS, status);
    if (status[31:24] != 0)
      sb.error($sformatf("%s: STATUS[31:24] reads %0d after the stop has drained, expected 0", what, status[31:24]));
    check_reg(`TAK_R_STATUS, 32'hFFFF_FF02, {what, ": STATUS"});
  endtask

  // End-event words of an event that must have every layer's hits and no
  // ingress flag, on m_track and m_mon
  function automatic void expect_whole(int mark, int mon_mark, tak_event ev, string what);
    bit [255:0] word;
    bit [31:0] mon_word;
    if (!find_end(mark, ev.tag, word)) sb.error($sformatf("%s: no end-event word of event %0d", what, ev.tag));
    else begin
      if (word[16 +: 9] != 0)
        sb.error($sformatf("%s: event %0d has flags %04x, expected none of PARITY to SS_RANGE", what, ev.tag,
                           word[16 +: 13]));
      if (word[80 +: 16] != 0) sb.error($sformatf("%s: event %0d has DROPPED %0d", what, ev.tag, word[80 +: 16]));
      if (int'(word[96 +: 12]) != ev.hit_count())
        sb.error($sformatf("%s: event %0d has HITS %0d, %0d sent", what, ev.tag, word[96 +: 12], ev.hit_count()));
    end
    if (!find_mon_end(mon_mark, ev.tag, mon_word))
      sb.error($sformatf("%s: no m_mon end-event word of event %0d", what, ev.tag));
    else if (mon_word[`TAK_ME_ERROR])
      sb.error($sformatf("%s: m_mon end-event word %08x of event %0d has the error bit", what, mon_word, ev.tag));
  endfunction

  // ------------------------------------------------------------------
  // Layer k not joined when run is cleared. Every other layer sends T and
  // T+1 with run set, run is cleared a few cycles after their last word,
  // and k sends its words a few cycles after the clear took effect. Both
  // events must end whole, and none of k's words is an idle drop.
  //
  // The variants:
  //   plain   k sends T and T+1 back to back
  //   pause   k sends T, and T+1 only after event T has ended
  //   joined  k sends T before the clear, so it is in push mode, and T+1 after
  //   rerun   run is set again before k sends T and T+1
  // ------------------------------------------------------------------
  function automatic tak_event unjoined_event(bit [7:0] tag, int layer);
    tak_event ev = gen.random_event(tag, urange(1, 3), shadow1[15:0]);
    while (ev.hits[layer].size() < 2) gen.add_noise(ev, layer);
    ev.word_gap_percent = 10;
    ev.word_gap_max = 3;
    return ev;
  endfunction

  function automatic void only_layer(tak_event ev, int layer, bit keep);
    for (int l = 0; l < 8; l++) ev.skip[l] = (l == layer) != keep;
  endfunction

  task automatic unjoined_round(int round, int layer, string variant, int delay, int timeout);
    tak_event first;
    tak_event second;
    bit [31:0] idle_before;
    bit [31:0] idle_after;
    bit [31:0] status;
    bit [255:0] word;
    int mark = end_log.size();
    int mon_mark = mon_end_log.size();
    int limit = 20000 + 3 * timeout;
    longint effect;
    string what = $sformatf("round %0d, layer %0d, %s", round, layer, variant);

    set_run(1);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), idle_before);
    first = unjoined_event(next_tag, layer);
    second = unjoined_event(next_tag + 8'd1, layer);
    clear_tag(first.tag);
    clear_tag(second.tag);
    next_tag = second.tag + 8'd1;

    // Every layer but k, and k's T when it joins first
    only_layer(first, layer, 0);
    if (variant == "joined") first.skip[layer] = 0;
    only_layer(second, layer, 0);
    send(first, cycle + 5);
    send(second);
    stop_wait_sent(what);

    // Clear, and set again for the rerun
    clocks(delay);
    set_run(0);
    effect = response_cycle;
    if (variant == "rerun") begin
      set_run(1);
      effect = response_cycle;
    end

    only_layer(first, layer, 1);
    only_layer(second, layer, 1);
    if (variant != "joined") send(first, effect + delay);
    if (variant == "pause") begin
      stop_wait_ends(mark, mon_mark, first.tag, 1, limit, what);
      reg_read(`TAK_R_STATUS, status);
      if (find_end(mark, second.tag, word))
        sb.error($sformatf("%s: event %0d ended before layer %0d sent it", what, second.tag, layer));
      if (status[0]) sb.error($sformatf("%s: STATUS %08x idle while event %0d waits", what, status, second.tag));
      if (status[31:24] != second.tag)
        sb.error($sformatf("%s: STATUS[31:24] reads %0d while event %0d is open", what, status[31:24], second.tag));
      clocks(urange(200, 1500));
      send(second);
    end else send(second, effect + delay);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, first.tag, 2, limit, what);

    expect_whole(mark, mon_mark, first, what);
    expect_whole(mark, mon_mark, second, what);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), idle_after);
    if (idle_after != idle_before)
      sb.error($sformatf("%s: IDLE_DROPS went from %0d to %0d", what, idle_before, idle_after));
    drain_or_end(what);
    check_counters(what);
    if (variant == "rerun") begin
      stop_wait_idle(what, status);
      set_run(0);
    end
    expect_stopped(what);
    $display("%s: events %0d and %0d whole, run cleared at %0d, layer %0d from %0d", what, first.tag, second.tag,
             effect, layer, effect + delay);
  endtask

  task automatic test_stop_unjoined(); /*verilator no_inline_task*/
    int timeout = 0;
    int rounds = 8;
    int layers[8] = '{0, 7, 3, 5, 1, 6, 2, 4};
    string variants[4] = '{"pause", "rerun", "joined", "plain"};
    bit mixed = $test$plusargs("mixed");
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 100000 + rounds * (30000 + 4 * timeout);
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), timeout);
    next_tag = 8'(urange(0, 255));
    for (int round = 0; round < rounds; round++) begin
      if (mixed) unjoined_round(round, layers[(round + round / 4) % 8], variants[round % 4], urange(1, 30), timeout);
      else unjoined_round(round, layers[round % 8], "plain", 5, timeout);
    end
    set_run(1);
    random_events(4, 4, 0, 20);
  endtask

  // ------------------------------------------------------------------
  // Restart at U, some tags after the newest tag of the run before. Every
  // layer sends U to U+5 and is held at its own place, run is cleared, and
  // the layers send the rest. Events up to the stop tag S come out, later
  // words are idle drops, and once drained E reads 0, so that the next
  // restart is taken at its own tag with its by-tag commit. The sweep
  // takes every offset from 1 to 255 in rising order.
  // ------------------------------------------------------------------
  localparam int RESTART_EVENTS = 6;

  function automatic int words_before(tak_event events[$], int layer, int index);
    int total = 0;
    for (int i = 0; i < index; i++) total += events[i].hits[layer].size() + 1;
    return total;
  endfunction

  // Event of the last word sent, when a layer has sent this many words
  function automatic int event_of(tak_event events[$], int layer, int words);
    for (int i = 0; i < events.size(); i++)
      if (words <= words_before(events, layer, i + 1)) return i;
    return events.size() - 1;
  endfunction

  // Place of a layer at the stop, as the count of its words sent: nothing,
  // everything, just after a tlast, or inside an event
  function automatic int random_place(tak_event events[$], int layer, bit unjoined);
    int index = urange(0, events.size() - 1);
    int hits = events[index].hits[layer].size();
    int earlier = words_before(events, layer, index);
    int pick = urange(0, 9);
    if (pick == 0 && unjoined) return 0;
    if (pick <= 2) return words_before(events, layer, events.size());
    if (pick <= 5 || hits == 0) return earlier + hits + 1;
    return earlier + urange(1, hits);
  endfunction

  task automatic restart_round(int round, int offset, bit [7:0] newest, bit unjoined, output bit [7:0] stop);
    tak_event events[$];
    int places[8];
    int stop_index = -1;
    bit [31:0] m0 = mode0(urange(5, 8), 8'h0, 1, chance(50), 1, 1, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    bit [31:0] status;
    bit [31:0] commit_value;
    bit [7:0] generation;
    bit [7:0] start = newest + 8'(offset);
    bit [255:0] word;
    int mark = end_log.size();
    int mon_mark = mon_end_log.size();
    longint deadline;
    string what = $sformatf("round %0d, U %0d, %0d after %0d", round, start, offset, newest);

    stop_wait_no_commit(what);
    commit(m0, m1, 1, start);
    reg_read(`TAK_R_STATUS, status);
    generation = status[23:16];
    set_run(1);

    for (int i = 0; i < RESTART_EVENTS; i++) begin
      tak_event ev = gen.random_event(start + 8'(i), urange(1, 3), m1[15:0]);
      ev.word_gap_percent = 20;
      ev.word_gap_max = 8;
      if (i == 0) foreach (ev.start_gap[l]) ev.start_gap[l] = urange(0, 40);
      while (ev.hits[1].size() < 2) gen.add_noise(ev, 1);
      while (ev.hits[3].size() < 2) gen.add_noise(ev, 3);
      while (ev.hits[4].size() < 2) gen.add_noise(ev, 4);
      events.push_back(ev);
    end

    // The first round holds the layers as found in the failing case: 0, 2
    // and 5 past the tlast of U+5, 1 and 3 inside U, 4 inside U+2, and 6
    // and 7 just past the tlast of U
    if (round == 0) begin
      places = '{default: words_before(events, 0, RESTART_EVENTS)};
      places[2] = words_before(events, 2, RESTART_EVENTS);
      places[5] = words_before(events, 5, RESTART_EVENTS);
      places[1] = urange(1, events[0].hits[1].size());
      places[3] = urange(1, events[0].hits[3].size());
      places[4] = words_before(events, 4, 2) + urange(1, events[2].hits[4].size());
      places[6] = events[0].hits[6].size() + 1;
      places[7] = events[0].hits[7].size() + 1;
    end else
      foreach (places[l]) places[l] = random_place(events, l, unjoined);
    if (places.or() == 0) places[urange(0, 7)] = 1;
    foreach (places[l])
      if (places[l] > 0 && event_of(events, l, places[l]) > stop_index) stop_index = event_of(events, l, places[l]);
    stop = start + 8'(stop_index);

    // Held at their places, run cleared, then the rest
    lane_budget = places;
    foreach (events[i]) send_next(events[i]);
    deadline = cycle + 20000;
    while ((hit_valid.or() != 0 || lane_budget.or() != 0) && cycle < deadline) @(posedge clk);
    if (hit_valid.or() != 0 || lane_budget.or() != 0) stop_fail($sformatf("%s: layers not at their places", what));
    clocks(5);
    set_run(0);
    lane_budget = '{default: -1};
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, start, stop_index + 1, 20000, what);
    drain_or_end(what);

    for (int i = stop_index + 1; i < RESTART_EVENTS; i++)
      if (find_end(mark, start + 8'(i), word))
        sb.error($sformatf("%s: event %0d came out after the stop at %0d", what, start + 8'(i), stop));
    if (find_end(mark, start, word) && word[`TAK_EE_GEN] != generation)
      sb.error($sformatf("%s: event %0d has generation %0d, the by-tag commit has %0d", what, start,
                         word[`TAK_EE_GEN], generation));
    reg_read(`TAK_R_COMMIT, commit_value);
    if (!commit_value[10] || commit_value[31:24] != start)
      sb.error($sformatf("%s: COMMIT %08x, expected taken by event %0d", what, commit_value, start));
    check_counters(what);
    expect_stopped(what);
    $display("%s: places %p, stop tag %0d, generation %0d", what, places, stop, generation);
  endtask

  task automatic test_stop_restart(); /*verilator no_inline_task*/
    int offsets[$];
    string sweep = "far";
    bit [7:0] newest;
    void'($value$plusargs("offsets=%s", sweep));
    if (sweep == "far") begin
      offsets.push_back(137);
      repeat (19) offsets.push_back(urange(128, 255));
    end else
      for (int offset = 1; offset < 256; offset++) offsets.push_back(offset);
    max_cycles = 100000 + offsets.size() * 40000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0);

    // First run up to T+5, stopped after its last word
    next_tag = 8'(urange(0, 255));
    for (int i = 0; i < RESTART_EVENTS; i++) send_next(gen.random_event(next_tag, urange(1, 3), shadow1[15:0]));
    stop_wait_sent("first run");
    clocks(5);
    set_run(0);
    newest = next_tag - 8'd1;
    drain_or_end("first run");
    expect_stopped("first run");

    foreach (offsets[r]) restart_round(r, offsets[r], newest, $test$plusargs("unjoined") && r > 0, newest);

    // A last run at an unrelated tag
    restart_round(offsets.size(), urange(1, 255), newest, 0, newest);
  endtask

  // Every round of the two tests below starts from a port reset, with the
  // tables loaded and an eight-layer set committed for the round's first
  // tag. The model takes that by-tag commit at once rather than holding the
  // event until the block's end-event word gives its generation, because a
  // held event would meet the stop only after the fact.
  task automatic stop_setup(bit [7:0] tag, int timeout, bit run);
    port_reset(8);
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, timeout);
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, tag);
    if (run) set_run(1);
  endtask

  task automatic read_idle_drops(output bit [31:0] value);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), value);
  endtask

  function automatic int layer_words(tak_event ev, int layer);
    return ev.hits[layer].size() + 1;
  endfunction

  // Words first to last - 1 of a layer's event, where word hits.size() is its tlast
  function automatic void queue_words(tak_event ev, int layer, int first, int last, longint not_before);
    for (int h = first; h < last; h++) begin
      hit_item_t item;
      item.tag = ev.tag;
      item.last = h == ev.hits[layer].size();
      item.data = item.last ? ev.end_word(layer) : ev.hits[layer][h];
      item.gap = (h > first && chance(10)) ? urange(1, 3) : 0;
      item.not_before = h == first ? not_before : 0;
      hit_queue[layer].push_back(item);
    end
  endfunction

  task automatic expect_hit_idle_drops(bit [31:0] start, int words, string what);
    bit [31:0] now;
    read_idle_drops(now);
    if (now - start != 32'(words))
      sb.error($sformatf("%s: IDLE_DROPS went from %0d to %0d, expected %0d more", what, start, now, words));
  endtask

  // ------------------------------------------------------------------
  // Later word at a stop. Every layer sends T and every layer but k sends
  // T+1, so k is in push mode at its boundary after the tlast of T when
  // run is cleared, and S is T+1. Five cycles after the clear took effect k
  // sends one word whose tag is S + d, a hit word or an end-event word, and
  // then its words of T+1. That word is an idle drop, k stays in push mode,
  // and T+1 comes out whole before the block goes idle.
  // ------------------------------------------------------------------
  task automatic later_word_round(int round, int layer, int distance, bit as_end, int timeout);
    tak_event first;
    tak_event second;
    hit_item_t stray;
    bit [31:0] idle_before;
    bit [7:0] start = 8'(urange(0, 255));
    int mark = end_log.size();
    int mon_mark = mon_end_log.size();
    int limit = 20000 + 3 * timeout;
    longint effect;
    int errors = sb.errors;
    string kind = "hit";
    string what;

    if (as_end) kind = "end-event";
    what = $sformatf("round %0d, layer %0d, %s word %0d after S", round, layer, kind, distance);

    stop_setup(start, timeout, 1);
    read_idle_drops(idle_before);
    first = unjoined_event(start, layer);
    second = unjoined_event(start + 8'd1, layer);
    clear_tag(first.tag);
    clear_tag(second.tag);

    // T everywhere, T+1 on every layer but k
    send(first, cycle + 5);
    only_layer(second, layer, 0);
    send(second);
    stop_wait_sent(what);
    clocks(5);
    set_run(0);
    effect = response_cycle;

    // The stray word, then k's T+1
    stray.tag = second.tag + 8'(distance);
    stray.last = as_end;
    stray.data = as_end ? with_parity({24'h0, 8'($urandom)}) : with_parity({8'h0, 8'(urange(0, 13)), 16'($urandom)});
    stray.gap = 0;
    stray.not_before = effect + 5;
    hit_queue[layer].push_back(stray);
    only_layer(second, layer, 1);
    send(second, effect + 5);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, first.tag, 2, limit, what);

    expect_whole(mark, mon_mark, first, what);
    expect_whole(mark, mon_mark, second, what);
    expect_hit_idle_drops(idle_before, 1, what);
    drain_or_end(what);
    check_counters(what);
    expect_stopped(what);
    $display("%s: T %0d, stray tag %0d, run cleared at %0d", what, first.tag, stray.tag, effect);
    if (sb.errors > errors) finish_test();
  endtask

  task automatic test_stop_later(); /*verilator no_inline_task*/
    int timeout = 0;
    int distances[$] = '{1, 127, 2, 5, 4, 126, 3, 64};
    string sweep = "edges";
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("distances=%s", sweep));
    if (sweep == "all") begin
      distances.delete();
      for (int d = 1; d < 128; d++) distances.push_back(d);
    end else
      repeat (8) distances.push_back(urange(6, 125));
    max_cycles = 100000 + distances.size() * (30000 + 4 * timeout);
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    foreach (distances[r]) later_word_round(r, r % 8, distances[r], (r / 8 + r) % 2 == 1, timeout);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  // ------------------------------------------------------------------
  // Close at a stop. With run clear, k sends its first hit word of T, an
  // idle drop. Run is set and k sends the rest of T, dropped as a join
  // drop of T since k is still inside the event at the port. The other
  // layers then push T, and run is cleared five cycles after their last
  // word, so S is T and k has taken the tlast of S. Layer k is finished at
  // once, T ends with JOIN_DROP and without k's hits, and every word of
  // T+1 is an idle drop.
  //
  // The variants:
  //   plain        as above
  //   silent       k sends nothing after its dropped tlast
  //   flush        run is set from the start, and a flush cuts k inside T
  //                before the others send T. k sends the rest of T after
  //                the others, so its drops go to the next event started.
  //   rerun        run is set again right after the clear, and every layer
  //                pushes T+1. T keeps JOIN_DROP from k's drops, and may
  //                also show TAG_AHEAD when k's T+1 word found T open.
  //   flush_rerun  flush, then the rerun. T ends with JOIN_DROP or
  //                TAG_AHEAD, and T+1 takes k's drops.
  // ------------------------------------------------------------------
  int dropped_outcomes[string];

  // Ingress flags of an end-event word against the flags that must and may be set
  function automatic void expect_ingress_flags(int mark, bit [7:0] tag, bit [8:0] must, bit [8:0] may, int hits,
                                               int dropped, string what, output bit [8:0] flags);
    bit [255:0] word;
    flags = 0;
    if (!find_end(mark, tag, word)) begin
      sb.error($sformatf("%s: no end-event word of event %0d", what, tag));
      return;
    end
    flags = word[16 +: 9];
    if ((flags & must) != must || (flags & ~(must | may)) != 0)
      sb.error($sformatf("%s: event %0d has flags %03x, expected %03x and at most %03x more", what, tag, flags, must,
                         may));
    if (int'(word[96 +: 12]) != hits)
      sb.error($sformatf("%s: event %0d has HITS %0d, expected %0d", what, tag, word[96 +: 12], hits));
    if (dropped >= 0 && int'(word[80 +: 16]) != dropped)
      sb.error($sformatf("%s: event %0d has DROPPED %0d, expected %0d", what, tag, word[80 +: 16], dropped));
  endfunction

  task automatic dropped_close_round(int round, int layer, string variant);
    tak_event first;
    tak_event second;
    bit cut = variant == "flush" || variant == "flush_rerun";
    bit rerun = variant == "rerun" || variant == "flush_rerun";
    bit [7:0] start = 8'(urange(0, 255));
    bit [31:0] idle_before;
    bit [31:0] status;
    bit [31:0] commit_value;
    bit [8:0] join_drop = 9'h1 << `TAK_F_JOIN_DROP;
    bit [8:0] ahead = 9'h1 << `TAK_F_TAG_AHEAD;
    bit [8:0] flags;
    bit [255:0] word;
    int head;
    int idle_words = 0;
    int others = 0;
    int mark = end_log.size();
    int mon_mark = mon_end_log.size();
    int set_delay = chance(50) ? urange(0, 4) : urange(5, 40);
    int errors = sb.errors;
    longint effect;
    longint resume;
    string outcome;
    string what = $sformatf("round %0d, layer %0d, %s", round, layer, variant);

    stop_setup(start, 0, cut);
    read_idle_drops(idle_before);
    first = unjoined_event(start, layer);
    second = unjoined_event(start + 8'd1, layer);
    clear_tag(first.tag);
    clear_tag(second.tag);
    for (int l = 0; l < 8; l++) if (l != layer) others += first.hits[l].size();

    // Head of k's T, an idle drop or cut by the flush
    head = cut ? urange(1, first.hits[layer].size()) : 1;
    queue_words(first, layer, 0, head, cycle + 5);
    stop_wait_sent(what);
    if (!cut) idle_words++;
    clocks(5);
    if (cut) begin
      clocks(20);
      flush_exact = 1;
      reg_write(`TAK_R_CTRL, 32'h3);
      flush_exact = 0;
      wait_flush_done();
      reg_read(`TAK_R_STATUS, status);
      reg_read(`TAK_R_COMMIT, commit_value);
      sb.flush_sync(status[15:8], commit_value);
    end else begin
      set_run(1);

      // Rest of k's T ahead of the others, so that its drops go to T
      queue_words(first, layer, head, layer_words(first, layer), cycle + 5);
      stop_wait_sent(what);
      clocks(20);
    end

    // The others push T. After a flush k finishes T behind them.
    only_layer(first, layer, 0);
    send(first, cycle + 5);
    stop_wait_sent(what);
    if (cut) begin
      clocks(20);
      queue_words(first, layer, head, layer_words(first, layer), cycle + 5);
      stop_wait_sent(what);
    end

    // Clear, and set again for the reruns
    clocks(5);
    if (rerun) begin
      int clear_id = axi_submit(1, `TAK_R_CTRL, 32'h0);
      int set_id;
      if (set_delay > 0) begin
        axi_wait(clear_id);
        clocks(set_delay - 1);
      end
      set_id = axi_submit(1, `TAK_R_CTRL, 32'h1);
      axi_wait(clear_id);
      effect = response_cycle;
      axi_wait(set_id);
      resume = response_cycle + 5;
    end else begin
      set_run(0);
      effect = response_cycle;
      resume = effect + 5;
    end

    // T+1, idle drops unless run was set again
    if (variant == "silent") only_layer(second, layer, 0);
    send(second, resume);
    if (!rerun)
      for (int l = 0; l < 8; l++) if (!second.skip[l]) idle_words += layer_words(second, l);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, first.tag, rerun ? 2 : 1, 20000, what);

    // T without k, and T+1 after a rerun
    if (variant == "flush_rerun")
      expect_ingress_flags(mark, first.tag, 0, join_drop | ahead, others, 0, what, flags);
    else if (cut) expect_ingress_flags(mark, first.tag, join_drop, 0, others, 0, what, flags);
    else
      expect_ingress_flags(mark, first.tag, join_drop, rerun ? ahead : 9'h0, others,
                           first.hits[layer].size(), what, flags);
    if (variant == "flush_rerun" && flags[`TAK_F_JOIN_DROP] == flags[`TAK_F_TAG_AHEAD])
      sb.error($sformatf("%s: event %0d has flags %03x, expected either JOIN_DROP or TAG_AHEAD", what, first.tag,
                         flags));
    outcome = flags[`TAK_F_TAG_AHEAD] ? "TAG_AHEAD" : "JOIN_DROP";
    if (variant == "rerun") expect_whole(mark, mon_mark, second, what);
    if (variant == "flush_rerun")
      expect_ingress_flags(mark, second.tag, join_drop, 0, second.hit_count(),
                           layer_words(first, layer) - head, what, flags);
    expect_hit_idle_drops(idle_before, idle_words, what);
    drain_or_end(what);
    if (!rerun && find_end(mark, second.tag, word))
      sb.error($sformatf("%s: event %0d came out after the stop at %0d", what, second.tag, first.tag));
    check_counters(what);
    if (rerun) begin
      clocks(5);
      set_run(0);
    end
    expect_stopped(what);
    if (rerun) dropped_outcomes[outcome] = dropped_outcomes.exists(outcome) ? dropped_outcomes[outcome] + 1 : 1;
    $display("%s: T %0d ended with %s, run cleared at %0d%s", what, first.tag, outcome, effect,
             rerun ? $sformatf(", set again %0d cycles after the response", set_delay) : "");
    if (sb.errors > errors) finish_test();
  endtask

  task automatic test_stop_dropped(); /*verilator no_inline_task*/
    int rounds = 8;
    string variant = "plain";
    string variants[5] = '{"plain", "flush", "rerun", "silent", "flush_rerun"};
    bit mixed = $test$plusargs("mixed");
    void'($value$plusargs("variant=%s", variant));
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 100000 + rounds * 40000;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    if (variant == "rerun" || variant == "flush_rerun" || mixed) tak_model_fork_at_run(1);
    for (int round = 0; round < rounds; round++)
      dropped_close_round(round, round % 8, mixed ? variants[(round + round / 8) % 5] : variant);
    tak_model_fork_at_run(0);
    foreach (dropped_outcomes[name]) $display("reruns: T ended with %s in %0d rounds", name, dropped_outcomes[name]);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  function automatic bit stop_test(string name);
    return name == "stop_unjoined" || name == "stop_restart" || name == "stop_later" || name == "stop_dropped";
  endfunction

  task automatic run_stop_test(string name);
    if (name == "stop_unjoined") test_stop_unjoined();
    else if (name == "stop_later") test_stop_later();
    else if (name == "stop_dropped") test_stop_dropped();
    else test_stop_restart();
  endtask
