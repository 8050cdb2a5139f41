// A stop that meets a silent layer whose newest pushed tlast has two tags 128 apart

  function automatic tak_event split_event(bit [7:0] tag);
    tak_event ev = gen.random_event(tag, urange(1, 3), shadow1[15:0]);
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 2) gen.add_noise(ev, l);
    return ev;
  endfunction

  // Tags come round within a round, so the commit checks forget the
  // earlier event of the same tag
  task automatic split_send(tak_event ev, longint not_before = 0);
    sb.first_in[ev.tag] = -1;
    sb.first_out[ev.tag] = -1;
    send_next(ev, not_before);
  endtask

  // ------------------------------------------------------------------
  // Every layer sends W and then R, and layer 6's first hit word of R has
  // bit 7 of its tag flipped. That word is behind in R, so R ends with
  // TAG_BEHIND and one dropped word, and layer 6's pushed tlast of R has
  // tag R and first tag R + 128. Layers 0 to 5 then send R + 1 to U - 1
  // without layers 6 and 7, with U = R + count, and an 8-layer event U
  // follows on every layer but 6. Run is cleared five cycles after its
  // last word and layer 6 sends U twenty cycles after the clear. Layer 6
  // has pushed nothing of U and its tlast of R lies count tags back, so U
  // must wait for it and come out whole, with no idle drop. With plain
  // set the tag is left alone, as a control of the expectation.
  // ------------------------------------------------------------------
  task automatic split_round(int round, int count, bit plain);
    tak_event warm;
    tak_event held;
    tak_event last;
    bit [7:0] start = 8'(urange(0, 255));
    bit [7:0] held_tag = start + 8'd1;
    bit [7:0] final_tag = held_tag + 8'(count);
    bit [7:0] odd_tag = plain ? held_tag : held_tag ^ 8'h80;
    bit [8:0] behind = 9'h1 << `TAK_F_TAG_BEHIND;
    bit [8:0] flags;
    bit [31:0] idle_before;
    int mark;
    int mon_mark;
    longint effect;
    string what = $sformatf("round %0d, layer 6 tlast of R %0d with first tag %0d, U %0d, %0d tags on", round,
                            held_tag, odd_tag, final_tag, count);

    port_reset(8);
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, 0);
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, start);
    set_run(1);
    read_idle_drops(idle_before);
    mark = end_log.size();
    mon_mark = mon_end_log.size();

    // W first, so that the flipped tag lies behind the newest tag when it is pushed
    warm = split_event(start);
    split_send(warm);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, start, 1, 20000, what);

    // R with the flipped first tag on layer 6
    held = split_event(held_tag);
    held.odd_index[6] = 0;
    held.odd_tag[6] = odd_tag;
    split_send(held);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, held_tag, 1, 20000, what);
    if (plain) expect_ingress_flags(mark, held_tag, 0, 0, held.hit_count(), 0, what, flags);
    else expect_ingress_flags(mark, held_tag, behind, 0, held.hit_count() - 1, 1, what, flags);

    // R + 1 to U - 1 on layers 0 to 5
    commit(mode0(5, 8'h0, 0, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, held_tag + 8'd1);
    mark = end_log.size();
    mon_mark = mon_end_log.size();
    for (int i = 1; i < count; i++) begin
      tak_event ev = new(held_tag + 8'(i));
      for (int l = 0; l < 6; l++) gen.add_noise(ev, l);
      ev.skip[6] = 1;
      ev.skip[7] = 1;
      split_send(ev);
    end
    stop_wait_sent(what, 20000 + 100 * count);
    stop_wait_ends(mark, mon_mark, held_tag + 8'd1, count - 1, 20000 + 100 * count, what);
    for (int i = 1; i < count; i++) expect_ingress_flags(mark, held_tag + 8'(i), 0, 0, 6, 0, what, flags);

    // U on every layer but 6 with eight layers, then the clear
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, final_tag);
    last = split_event(final_tag);
    mark = end_log.size();
    mon_mark = mon_end_log.size();
    only_layer(last, 6, 0);
    split_send(last, cycle + 5);
    stop_wait_sent(what);
    clocks(5);
    set_run(0);
    effect = response_cycle;

    // Layer 6's U after the clear
    only_layer(last, 6, 1);
    send(last, effect + 20);
    stop_wait_sent(what);
    stop_wait_ends(mark, mon_mark, final_tag, 1, 20000, what);

    for (int l = 0; l < 8; l++) last.skip[l] = 0;
    expect_whole(mark, mon_mark, last, what);
    expect_hit_idle_drops(idle_before, 0, what);
    drain_or_end(what);
    check_counters(what);
    expect_stopped(what);
    $display("%s: run cleared at %0d, layer 6 from %0d", what, effect, effect + 20);
  endtask

  task automatic test_stale_tlast_split(); /*verilator no_inline_task*/
    int counts[$] = '{128, 256};
    bit plain = $test$plusargs("plain");
    max_cycles = 100000 + counts.size() * 120000;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    foreach (counts[r]) split_round(r, counts[r], plain);

    // Ordinary traffic after the last stop
    set_run(1);
    next_tag = 8'(urange(0, 255));
    random_events(4, 4, 0, 20);
  endtask

  function automatic bit split_test(string name);
    return name == "stale_tlast_split";
  endfunction
