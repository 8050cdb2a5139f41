  // Orders of late words after a timeout cut of layer 7

  // The event is cut on layer 7 at its first word, so the layer sends
  // nothing of it and the model closes the layer at the start
  task automatic send_cut(output tak_event ev);
    ev = gen.random_event(next_tag, 4, shadow1[15:0]);
    ev.skip[7] = 1;
    tak_model_timeout_after(7, ev.tag, 0);
    send_next(ev);
  endtask

  task automatic send_behind(bit [7:0] tag, longint not_before);
    bit first = 1;
    hit_item_t item;
    item.tag = tag;
    item.last = 0;
    item.data = with_parity({8'h0, 8'(urange(0, 7)), 16'($urandom)});
    push_item(7, item, 0, not_before, first);
  endtask

  task automatic commit_layers(bit eight);
    commit(mode0(6, 8'h0, eight, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, next_tag);
  endtask

  // The other layers go in 100 cycles after the late words, so that the
  // late words meet the event while it is current. A 6-layer event leaves
  // layer 7 empty.
  task automatic send_after(bit eight, longint not_before);
    tak_event ev = gen.random_event(next_tag, 4, shadow1[15:0]);
    ev.skip[7] = !eight;
    send_next(ev, not_before);
  endtask

  task automatic test_cut_order(); /*verilator no_inline_task*/
    tak_event first;
    tak_event second;
    longint late_at;
    max_cycles = 200000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 150);
    random_events(2, 4, 0, 20);
    wait_drained(50);

    // A behind word reaches the cut layer ahead of the late words, in a
    // 6-layer event and in an 8-layer event
    for (int round = 0; round < 2; round++) begin
      bit eight = round == 1;
      commit_layers(1);
      send_cut(first);
      commit_layers(eight);
      late_at = cycle + 800;
      $display("round %0d: event %0d cut on layer 7, a word of event %0d and the late words at cycle %0d, next event with %0d layers",
               round, first.tag, first.tag - 8'd3, late_at, eight ? 8 : 6);
      send_behind(first.tag - 8'd3, late_at);
      send_late_layer(first, 7, late_at, 0);
      send_after(eight, late_at + 100);
      wait_drained(50);
    end

    // A second cut of layer 7 before the late words of the first arrive.
    // Both come in a 6-layer event, then in an 8-layer event, and in the
    // last round the late words of the second come after the 6-layer event
    // has ended.
    for (int round = 2; round < 5; round++) begin
      bit eight = round == 3;
      commit_layers(1);
      send_cut(first);
      send_cut(second);
      commit_layers(eight);
      late_at = cycle + 800;
      $display("round %0d: events %0d and %0d cut on layer 7, late words at cycle %0d, next event with %0d layers",
               round, first.tag, second.tag, late_at, eight ? 8 : 6);
      send_late_layer(first, 7, late_at, 0);
      if (round != 4) send_late_layer(second, 7, late_at, 0);
      send_after(eight, late_at + 100);
      wait_drained(50);
      if (round == 4) begin
        commit_layers(1);
        send_late_layer(second, 7, cycle, 0);
        send_after(1, cycle + 100);
        wait_drained(50);
      end
    end

    // Both sets of late words meet a 6-layer event whose other layers are
    // in, with the tlast of layer 0 held for 120 cycles
    begin
      tak_event ev;
      commit_layers(1);
      send_cut(first);
      send_cut(second);
      commit_layers(0);
      wait_drained(50);
      ev = gen.random_event(next_tag, 4, shadow1[15:0]);
      ev.skip[7] = 1;
      ev.end_gap[0] = 120;
      $display("round 5: events %0d and %0d cut on layer 7, late words in the 6-layer event %0d", first.tag,
               second.tag, ev.tag);
      send_next(ev, cycle);
      send_late_layer(first, 7, cycle + 10, 0);
      send_late_layer(second, 7, 0, 0);
      wait_drained(50);
    end

    random_events(3, 4, 0, 20);
  endtask
