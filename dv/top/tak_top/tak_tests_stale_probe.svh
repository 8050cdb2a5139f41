// A layer whose port drops its words at a stop, and whose end-event tag runs far ahead of E

  // ------------------------------------------------------------------
  // With run clear, k sends the first word of T, an idle drop that leaves
  // k inside T at the port. Run is set, the others push T and T+1, and run
  // is cleared, so S is T+1 and k is out of push mode. k then sends, with
  // no idle cycle, the rest of T, T+1 with a later tag on its first word
  // (so k passes S and drops T+1 too), and empty events up to T+2+tail-1.
  // The port has dropped k's words of T and T+1 while run is clear, so
  // neither event may wait for the timeout: both end with JOIN_DROP, the
  // others' hits and no TIMEOUT. With a tail of 126 the last end tag is
  // T+127 and still lies at or after T. With 127 it is T+128, which reads
  // as before T, and the port was never empty while a nearer tag was held.
  // ------------------------------------------------------------------
  localparam int STALE_TIMEOUT = 1500;

  task automatic stale_stream_round(int round, int layer, int tail);
    tak_event first;
    tak_event second;
    hit_item_t item;
    bit [7:0] start = 8'(urange(0, 255));
    bit [8:0] join_drop = 9'h1 << `TAK_F_JOIN_DROP;
    bit [8:0] flags_first;
    bit [8:0] flags_second;
    bit [31:0] idle_before;
    int mark = end_log.size();
    int mon_mark = mon_end_log.size();
    int others_first = 0;
    int others_second = 0;
    int words = 0;
    longint effect;
    longint stream_end;
    string what = $sformatf("round %0d, layer %0d, tail %0d", round, layer, tail);

    stop_setup(start, STALE_TIMEOUT, 0);
    read_idle_drops(idle_before);
    first = unjoined_event(start, layer);
    second = unjoined_event(start + 8'd1, layer);
    clear_tag(first.tag);
    clear_tag(second.tag);
    for (int l = 0; l < 8; l++)
      if (l != layer) begin
        others_first += first.hits[l].size();
        others_second += second.hits[l].size();
      end

    // Head of k's T with run clear
    item.tag = first.tag;
    item.last = 0;
    item.data = first.hits[layer][0];
    item.gap = 0;
    item.not_before = cycle + 5;
    hit_queue[layer].push_back(item);
    words++;
    stop_wait_sent(what);
    clocks(5);

    // The others push T and T+1
    set_run(1);
    only_layer(first, layer, 0);
    only_layer(second, layer, 0);
    send(first, cycle + 5);
    send(second);
    stop_wait_sent(what);
    clocks(5);
    set_run(0);
    effect = response_cycle;

    // Rest of T, T+1 behind a later first tag, then the empty events
    for (int h = 1; h <= first.hits[layer].size(); h++) begin
      item.tag = first.tag;
      item.last = h == first.hits[layer].size();
      item.data = item.last ? first.end_word(layer) : first.hits[layer][h];
      item.not_before = h == 1 ? effect + 5 : 0;
      hit_queue[layer].push_back(item);
      words++;
    end
    for (int h = 0; h <= second.hits[layer].size(); h++) begin
      item.tag = h == 0 ? second.tag + 8'd64 : second.tag;
      item.last = h == second.hits[layer].size();
      item.data = item.last ? second.end_word(layer) : second.hits[layer][h];
      item.not_before = 0;
      hit_queue[layer].push_back(item);
      words++;
    end
    for (int e = 0; e < tail; e++) begin
      item.tag = second.tag + 8'd1 + 8'(e);
      item.last = 1;
      item.data = with_parity(32'h0);
      hit_queue[layer].push_back(item);
      words++;
    end
    stop_wait_sent(what);
    stream_end = cycle;

    stop_wait_ends(mark, mon_mark, first.tag, 2, 20000 + 3 * STALE_TIMEOUT, what);
    expect_ingress_flags(mark, first.tag, join_drop, 0, others_first, 0, what, flags_first);
    expect_ingress_flags(mark, second.tag, join_drop, 0, others_second, 0, what, flags_second);
    expect_hit_idle_drops(idle_before, words, what);
    $display("%s: T %0d flags %03x, T+1 flags %03x, stream of %0d words ended at %0d, last end tag %0d",
             what, first.tag, flags_first, flags_second, words, stream_end, second.tag + 8'(tail));
    drain_or_end(what);
    check_counters(what);
    expect_stopped(what);
  endtask

  task automatic test_stale_stream(); /*verilator no_inline_task*/
    max_cycles = 200000;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    tak_model_resolve_external(0);
    stale_stream_round(0, 3, 126);
    stale_stream_round(1, 5, 127);
  endtask
