// Stops that meet a layer whose port last took an end-event word far behind the expected tag

  localparam int PATH_AHEAD = 24;

  bit       path_eight = 1;
  bit [7:0] path_tags[$];
  bit [8:0] path_flags[$];
  int       path_hits[$];
  int       path_dropped[$];
  string    path_layers[$];

  function automatic bit [31:0] path_mode0(bit eight);
    return mode0(eight ? 7 : 5, 8'h0, eight, 1, 1, 1, 16, 0);
  endfunction

  // Every layer has hits, so that a layer lost at the stop shows in HITS
  function automatic tak_event path_full(bit [7:0] tag);
    tak_event ev = gen.random_event(tag, urange(1, 3), shadow1[15:0]);
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 2) gen.add_noise(ev, l);
    ev.word_gap_percent = 5;
    ev.word_gap_max = 4;
    return ev;
  endfunction

  function automatic tak_event path_filler(bit [7:0] tag);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) repeat (urange(1, 3)) gen.add_noise(ev, l);
    return ev;
  endfunction

  // Hits of the active layers but the silent one
  function automatic int path_hits_of(tak_event ev, bit eight, int silent);
    int total = 0;
    for (int l = 0; l < (eight ? 8 : 6); l++) if (l != silent) total += ev.hits[l].size();
    return total;
  endfunction

  function automatic void path_expect(tak_event ev, bit eight, int silent, bit [8:0] flags, int dropped);
    string sizes = "";
    path_tags.push_back(ev.tag);
    path_flags.push_back(flags);
    path_hits.push_back(path_hits_of(ev, eight, silent));
    path_dropped.push_back(dropped);
    for (int l = 0; l < 8; l++) sizes = {sizes, $sformatf(" %0d", ev.hits[l].size())};
    path_layers.push_back(sizes);
  endfunction

  task automatic path_commit(bit [7:0] tag, bit eight);
    if (eight == path_eight) return;
    commit(path_mode0(eight), mode1(16'h0, 256), 1, tag);
    path_eight = eight;
  endtask

  // Tags come round within a round, so the commit checks forget the
  // earlier event of the same tag
  task automatic path_send(tak_event ev, bit eight, longint not_before = 0);
    path_commit(ev.tag, eight);
    sb.first_in[ev.tag] = -1;
    sb.first_out[ev.tag] = -1;
    send_next(ev, not_before);
  endtask

  // At most PATH_AHEAD events queued beyond the last end-event word, which
  // also keeps the model's planned cuts within its queue
  task automatic path_throttle(int mark, string what);
    longint deadline = cycle + 20000;
    while (path_tags.size() - (end_log.size() - mark) > PATH_AHEAD && cycle < deadline) @(posedge clk);
    if (path_tags.size() - (end_log.size() - mark) > PATH_AHEAD)
      stop_fail($sformatf("%s: %0d events without an end-event word", what, path_tags.size() - (end_log.size() - mark)));
  endtask

  task automatic path_wait_expected(bit [7:0] tag, string what);
    bit [31:0] status;
    longint deadline = cycle + 20000;
    do reg_read(`TAK_R_STATUS, status); while (status[31:24] != tag && cycle < deadline);
    if (status[31:24] != tag) stop_fail($sformatf("%s: STATUS[31:24] never reads %0d", what, tag));
  endtask

  task automatic path_wait_ends(int mark, int mon_mark, int limit, string what);
    longint deadline = cycle + limit;
    while ((end_log.size() < mark + path_tags.size() || mon_end_log.size() < mon_mark + path_tags.size()) &&
           cycle < deadline)
      @(posedge clk);
    if (end_log.size() < mark + path_tags.size() || mon_end_log.size() < mon_mark + path_tags.size())
      stop_fail($sformatf("%s: %0d of %0d end-event words and %0d m_mon end-event words within %0d cycles", what,
                          end_log.size() - mark, path_tags.size(), mon_end_log.size() - mon_mark, limit));
  endtask

  // Every end-event word of the round in order, with exactly its ingress
  // flags, HITS and DROPPED, and nothing more
  function automatic void path_check(int mark, int mon_mark, string what);
    if (end_log.size() != mark + path_tags.size())
      sb.error($sformatf("%s: %0d end-event words, expected %0d", what, end_log.size() - mark, path_tags.size()));
    if (mon_end_log.size() != mon_mark + path_tags.size())
      sb.error($sformatf("%s: %0d m_mon end-event words, expected %0d", what, mon_end_log.size() - mon_mark,
                         path_tags.size()));
    foreach (path_tags[i]) begin
      bit [255:0] word;
      bit [31:0] mon_word;
      if (mark + i >= end_log.size() || mon_mark + i >= mon_end_log.size()) break;
      word = end_log[mark + i];
      mon_word = mon_end_log[mon_mark + i];
      if (word[`TAK_EE_TAG] != path_tags[i] || mon_word[`TAK_ME_TAG] != path_tags[i]) begin
        sb.error($sformatf("%s: end-event word %0d has tag %0d and m_mon tag %0d, expected %0d", what, i,
                           word[`TAK_EE_TAG], mon_word[`TAK_ME_TAG], path_tags[i]));
        break;
      end
      if (word[16 +: 9] != path_flags[i] || int'(word[96 +: 12]) != path_hits[i] ||
          int'(word[80 +: 16]) != path_dropped[i])
        sb.error($sformatf("%s: event %0d has flags %03x, HITS %0d, DROPPED %0d, expected %03x, %0d, %0d (hits sent by layer%s)",
                           what, path_tags[i], word[16 +: 9], word[96 +: 12], word[80 +: 16], path_flags[i],
                           path_hits[i], path_dropped[i], path_layers[i]));
      if (mon_word[`TAK_ME_ERROR] != (path_flags[i] != 0))
        sb.error($sformatf("%s: m_mon end-event word %08x of event %0d, error bit expected %0d", what, mon_word,
                           path_tags[i], path_flags[i] != 0));
    end
  endfunction

  task automatic path_setup(bit [7:0] first, int timeout, bit eight);
    port_reset(8);
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, timeout);
    commit(path_mode0(eight), mode1(16'h0, 256), 1, first);
    path_eight = eight;
  endtask

  task automatic path_flush();
    bit [31:0] status;
    bit [31:0] commit_value;
    flush_exact = 1;
    reg_write(`TAK_R_CTRL, 32'h3);
    flush_exact = 0;
    wait_flush_done();
    reg_read(`TAK_R_STATUS, status);
    reg_read(`TAK_R_COMMIT, commit_value);
    sb.flush_sync(status[15:8], commit_value);
  endtask

  // ------------------------------------------------------------------
  // Layer k's port takes the end-event word of event R and leaves push
  // mode, E is kept, and k stays silent while E runs on to R + distance.
  // Every layer but k then sends E, run is cleared once E is open, and k
  // sends E twenty cycles after the clear. k has not passed the stop tag E
  // and pushes it, so E must wait for k and come out whole.
  //
  // How k comes to hold R:
  //   rerun    k pushes the tlast of S = R and leaves push mode at a stop.
  //            Layer h holds back its tlast of S, so S stays open and run is
  //            set again with E kept.
  //   idle     as rerun with S = R - 1, and k sends R while run is clear,
  //            so R is idle drops
  //   late     S = R is a six-layer event without k and h's tlast, so the
  //            timeout closes h. k sends S after S has ended and leaves push
  //            mode at the stop, h stays in push mode, and its late tlast
  //            follows once run is set again.
  //   flush    a flush cuts k inside R, and k sends the rest of R as join
  //            drops of the next event
  //   restart  as flush, and the other layers restart at E - 3
  //   forget   after a stop has forgotten E, k sends the head of R while run
  //            is clear and the rest as join drops once run is set, and the
  //            other layers restart at E - 3
  // In the last two, R is taken while E is not known. Where it lies 0 to 4
  // tags after the first E it counts, and the stop finishes k in E.
  //
  // While k is silent the events have six layers with 6 and 7 silent, or
  // eight layers with k closed by the timeout.
  // ------------------------------------------------------------------
  task automatic path_round(int round, string way, bit six, int layer, int distance, bit six_stop, int timeout,
                            bit reset, bit reset_next);
    tak_event first_event;
    tak_event stop_event;
    tak_event held_event;
    tak_event last_event;
    hit_item_t held;
    bit [8:0] join_drop = 9'h1 << `TAK_F_JOIN_DROP;
    bit [8:0] cut = 9'h1 << `TAK_F_TIMEOUT;
    bit [31:0] idle_before;
    bit [7:0] first;
    bit [7:0] held_tag;
    bit [7:0] final_tag;
    bit [7:0] quiet_first;
    bit early_kept;
    bit cut_way = way == "flush" || way == "restart" || way == "forget";
    bit early_six = six_stop || (six && way != "rerun" && way != "idle");
    int hold = layer == 0 ? 1 : 0;
    int idle_words = 0;
    int head;
    int rest = 0;
    int mark;
    int mon_mark;
    int limit = 20000 + 3 * timeout;
    int errors = sb.errors;
    longint effect;
    string what;

    first = reset ? 8'(urange(0, 255)) : next_tag;
    held_tag = way == "idle" ? first + 8'd2 : first + 8'd1;
    final_tag = held_tag + 8'(distance);
    if (way == "restart" || way == "forget") quiet_first = final_tag - 8'd3;
    else if (way == "rerun" || way == "late") quiet_first = held_tag + 8'd1;
    else quiet_first = held_tag;
    early_kept = (way == "restart" || way == "forget") && 8'(held_tag - quiet_first) <= 8'd4;
    what = $sformatf("round %0d, %s, layer %0d holds %0d, E %0d, %0d tags on, %0s", round, way, layer, held_tag,
                     final_tag, distance, six ? "six layers" : "timeout");
    path_tags.delete();
    path_flags.delete();
    path_hits.delete();
    path_dropped.delete();
    path_layers.delete();

    if (reset) path_setup(first, timeout, !early_six);
    else path_commit(first, !early_six);
    set_run(1);
    read_idle_drops(idle_before);
    mark = end_log.size();
    mon_mark = mon_end_log.size();

    // First event on every layer
    first_event = path_full(first);
    path_send(first_event, !early_six);
    path_expect(first_event, !early_six, -1, 0, 0);

    if (cut_way) begin
      // Head of R on k, the flush or the forget, and the rest of R dropped
      // while run is set
      held_event = path_full(held_tag);
      stop_wait_sent(what);
      path_wait_ends(mark, mon_mark, limit, what);
      drain_or_end(what);
      head = urange(1, held_event.hits[layer].size());
      if (way == "forget") begin
        set_run(0);
        expect_stopped(what);
        queue_words(held_event, layer, 0, head, cycle + 5);
        idle_words = head;
        stop_wait_sent(what);
        clocks(5);
        set_run(1);
      end else begin
        queue_words(held_event, layer, 0, head, cycle + 5);
        stop_wait_sent(what);
        clocks(20);
        path_flush();
      end
      queue_words(held_event, layer, head, layer_words(held_event, layer), cycle + 5);
      rest = layer_words(held_event, layer) - head;
      stop_wait_sent(what);
      clocks(20);
    end else begin
      // S with h's tlast held back, then the stop and run set again
      stop_event = path_full(way == "idle" ? first + 8'd1 : held_tag);
      if (way == "late") begin
        stop_event.skip[layer] = 1;
        tak_model_timeout_after(hold, stop_event.tag, stop_event.hits[hold].size());
      end
      path_send(stop_event, !early_six);
      held = hit_queue[hold].pop_back();
      path_expect(stop_event, !early_six, -1, way == "late" ? cut : 9'h0, 0);
      stop_wait_sent(what);
      if (way == "late") begin
        path_wait_ends(mark, mon_mark, limit, what);
        only_layer(stop_event, layer, 1);
        send(stop_event, cycle + 5);
        stop_wait_sent(what);
        clocks(20);
      end
      clocks(5);
      set_run(0);
      if (way == "idle") begin
        held_event = path_full(held_tag);
        queue_words(held_event, layer, 0, layer_words(held_event, layer), cycle + 5);
        idle_words = layer_words(held_event, layer);
        stop_wait_sent(what);
        clocks(5);
      end else clocks(urange(1, 20));
      set_run(1);
      held.gap = 0;
      held.not_before = cycle + 5;
      hit_queue[hold].push_back(held);
      stop_wait_sent(what);
      if (way == "late") clocks(20);
    end

    // k silent up to E
    for (bit [7:0] tag = quiet_first; tag != final_tag; tag++) begin
      tak_event ev = (way != "rerun" && way != "late" && tag == held_tag) ? held_event : path_filler(tag);
      bit [8:0] flags = six ? 9'h0 : cut;
      int dropped = 0;
      if (tag == quiet_first && cut_way) begin
        flags |= join_drop;
        dropped = rest;
      end
      if (way == "late" && tag == quiet_first) dropped = 1;
      for (int l = 0; l < 8; l++) ev.skip[l] = six ? l >= 6 : l == layer;
      if (!six) tak_model_timeout_after(layer, tag, 0);
      path_send(ev, !six);
      path_expect(ev, !six, six ? -1 : layer, flags, dropped);
      path_throttle(mark, what);
    end

    // E on every layer but k once E - 1 has ended, since an inactive layer
    // drops a word 5 or more tags ahead as a bad tag. Run is cleared once E
    // is open, and k follows.
    path_wait_ends(mark, mon_mark, 20000 + 1000 * PATH_AHEAD + 2 * timeout * PATH_AHEAD, what);
    last_event = path_full(final_tag);
    only_layer(last_event, layer, 0);
    path_send(last_event, 1);
    stop_wait_sent(what);
    path_wait_expected(final_tag, what);
    set_run(0);
    effect = response_cycle;
    only_layer(last_event, layer, 1);
    send(last_event, effect + 20);
    for (int l = 0; l < 8; l++) last_event.skip[l] = 0;
    // A tag taken while E was not known counts when it lies 0 to 4 tags after the first E, so the
    // stop then finishes k, and k's words of E are idle drops after the forget
    if (early_kept) begin
      path_expect(last_event, 1, layer, join_drop, 0);
      idle_words += layer_words(last_event, layer);
    end else path_expect(last_event, 1, -1, 0, 0);
    stop_wait_sent(what);
    path_wait_ends(mark, mon_mark, limit, what);
    path_check(mark, mon_mark, what);
    drain_or_end(what);
    if (end_log.size() != mark + path_tags.size() || mon_end_log.size() != mon_mark + path_tags.size())
      sb.error($sformatf("%s: %0d end-event words and %0d m_mon end-event words after the drain, expected %0d", what,
                         end_log.size() - mark, mon_end_log.size() - mon_mark, path_tags.size()));
    expect_hit_idle_drops(idle_before, idle_words, what);
    check_counters(what);
    expect_stopped(what);
    $display("%s: %0d events checked, run cleared at %0d, layer %0d from %0d", what, path_tags.size(), effect, layer,
             effect + 20);
    if (sb.errors > errors && !reset_next) finish_test();
  endtask

  typedef struct {
    string way;
    bit    six;
    int    layer;
    int    distance;
    bit    six_stop;
  } path_plan_t;

  function automatic path_plan_t path_plan(string way, bit six, int layer, int distance, bit six_stop = 0);
    path_plan_t plan;
    plan.way = way;
    plan.six = six;
    plan.layer = layer;
    plan.distance = distance;
    plan.six_stop = six_stop;
    return plan;
  endfunction

  // Rounds from a port reset each, or one run that forgets E between rounds
  task automatic path_rounds(path_plan_t plans[$], int timeout, bit sweep); /*verilator no_inline_task*/
    longint budget = 100000;
    foreach (plans[r]) budget += 40000 + (plans[r].distance + 4) * (plans[r].six ? 300 : timeout + 300);
    max_cycles = budget;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    foreach (plans[r])
      path_round(r, plans[r].way, plans[r].six, plans[r].layer, plans[r].distance, plans[r].six_stop, timeout,
                 !sweep || r == 0, !sweep && r < plans.size() - 1);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  task automatic run_path_test(string name); /*verilator no_inline_task*/
    path_plan_t plans[$];
    int timeout = 0;
    void'($value$plusargs("timeout=%d", timeout));
    if (timeout == 0 && (name == "stale_end_timeout" || name == "stale_end_late")) timeout = 300;
    case (name)
      "stale_end_rerun": begin
        plans = '{path_plan("rerun", 1, 6, 130), path_plan("rerun", 1, 7, 131, 1), path_plan("rerun", 1, 6, 255),
                  path_plan("rerun", 1, 7, urange(132, 254)), path_plan("rerun", 1, 6, 129 + 64, 1)};
      end
      "stale_end_timeout": begin
        plans = '{path_plan("rerun", 0, 6, 130), path_plan("flush", 0, 6, 129), path_plan("idle", 0, 6, 131),
                  path_plan("rerun", 0, urange(0, 7), urange(130, 200)), path_plan("flush", 0, 0, 140)};
      end
      "stale_end_sweep": begin
        int distances[$] = '{1, 2, 127, 128, 129, 130, 254, 255, urange(3, 126), urange(131, 253)};
        foreach (distances[r]) plans.push_back(path_plan("rerun", 1, 6 + r % 2, distances[r], r % 3 == 2));
      end
      "stale_end_flush": begin
        plans = '{path_plan("flush", 1, 6, 129), path_plan("flush", 1, 7, 130), path_plan("flush", 1, 6, 255),
                  path_plan("flush", 1, 7, urange(131, 254))};
      end
      "stale_end_idle": begin
        plans = '{path_plan("idle", 1, 6, 129), path_plan("idle", 1, 7, 130, 1), path_plan("idle", 1, 7, urange(131, 254)),
                  path_plan("idle", 1, 6, 255)};
      end
      "stale_end_late": begin
        plans = '{path_plan("late", 1, 6, 130), path_plan("late", 1, 7, 129), path_plan("late", 1, 6, 255),
                  path_plan("late", 1, 7, urange(131, 254))};
      end
      "stale_end_restart": begin
        plans = '{path_plan("restart", 1, 7, 131), path_plan("forget", 1, 6, 130), path_plan("restart", 1, 6, 200),
                  path_plan("forget", 1, 7, 132), path_plan("restart", 1, 7, 255), path_plan("forget", 1, 6, 255)};
      end
      default: ;
    endcase
    path_rounds(plans, timeout, name == "stale_end_sweep");
  endtask

  function automatic bit path_test(string name);
    return name == "stale_end_rerun" || name == "stale_end_timeout" || name == "stale_end_sweep" ||
           name == "stale_end_flush" || name == "stale_end_idle" || name == "stale_end_late" ||
           name == "stale_end_restart";
  endfunction
