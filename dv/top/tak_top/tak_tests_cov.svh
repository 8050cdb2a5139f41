  // Runs for code and functional coverage that the other tests leave out

  // Two malformed load packets, then a good one: a bad target on a header that carries tlast, and
  // an empty packet whose header has no tlast, so the loader must drain it. The pattern of the
  // good packet must then fire like any other.
  task automatic test_cov_load_format(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    int address = 77;
    max_cycles = 200000;
    random_tables();
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    set_run(0);
    wait_status_idle();

    tables.header(beats, 9, 0, 0);
    tables.header(beats, 1, 0, 0);
    beats[$].last = 0;
    tables.data_beat(beats, 64'h0123_4567_89AB_CDEF, 0);
    tables.data_beat(beats, 64'h0, 1);
    tables.pattern[address] = tables.random_pattern(0);
    tables.header(beats, 0, address, 1);
    tables.data_beat(beats, tables.pattern[address][63:0], 0);
    tables.data_beat(beats, tables.pattern[address][127:64], 0);
    tables.data_beat(beats, {48'h0, tables.pattern[address][143:128]}, 1);
    load(beats);
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_LOAD_FORMAT, 32'h1 << `TAK_F_LOAD_FORMAT,
               "STICKY after malformed packets");
    check_reg(`TAK_R_STICKY, 32'hFFFF_FFFF, "STICKY after malformed packets");
    set_run(1);

    for (int i = 0; i < 6; i++) begin
      tak_event ev = gen.random_event(next_tag, 1, 16'h0);
      gen.plant(ev, address, 8'hFF, 1, 2, 0);
      ev.shuffle_hits();
      send_next(ev, cycle + urange(0, 40));
    end
    wait_drained(100);
    if (road_log.find_first_index(x) with (x == address).size() == 0)
      sb.error($sformatf("pattern %0d of the packet after the drained one never fired", address));
  endtask

  // The random run with the AXI4-Lite responses stalled at random, so the block must hold bvalid
  // and rvalid with their data
  task automatic test_cov_axi_stall(); /*verilator no_inline_task*/
    axi_ready_percent = 30;
    test_random();
  endtask

  // Every cell of layers, widest don't-care width, bitmap and recovery, each with its own event
  // tag commit, stepping through thresholds 4 to 8, required masks and sharing thresholds
  task automatic test_cov_modes(); /*verilator no_inline_task*/
    max_cycles = 800000;
    random_tables(1);
    shape_six = 1;
    track_ready_percent = 80;
    mon_ready_percent = 80;
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 0, 0, 1, 16, 0), mode1(16'h0, 256), 8000);
    for (int point = 0; point < 24; point++) begin
      bit eight = point[0];
      int width = (point / 2) % 3;
      bit bitmap = (point / 6) % 2;
      bit recovery = point / 12;
      int layers = eight ? 8 : 6;
      bit [7:0] required = (point % 3 == 0) ? 8'h00 : ((point % 3 == 1) ? 8'h04 : 8'h0B);
      bit [15:0] dcw = 0;
      for (int l = 0; l < 8; l++)
        dcw[2 * l +: 2] = (l == point % layers) ? 2'(width) : 2'(urange(0, width));
      if (width == 2 && chance(50)) dcw[2 * ((point + 1) % layers) +: 2] = 2'd3;
      commit(mode0(4 + point % 5, required, eight, bitmap, recovery, 1, urange(0, 24), point % 9),
             mode1(dcw, 256), 1, next_tag);
      repeat (3) begin
        tak_event ev = gen.random_event(next_tag, urange(1, 6), dcw);
        send_next(ev, cycle + urange(0, 50));
      end
    end
    wait_drained(100);
  endtask

  // Flushes while an event streams in, so the ssmap is busy at the flush and the rest of the cut
  // event is dropped as joining, which the next event started must flag.
  // The next events are queued only once every lane has sent the rest of the cut event. A word
  // dropped while joining counts in the next event started, and the interface gives no delay
  // from a port word to the start it causes, so a drop that overlaps that delay has no defined
  // event.
  task automatic test_cov_flush_streaming(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);

    // A whole event takes the commit of the bring-up, so no cut event can take it
    random_events(1, 3, 0, 0);
    wait_drained(100);

    for (int f = 0; f < 4; f++) begin
      bit [7:0] tag = next_tag;
      longint start = cycle;
      tak_event ev = gen.random_event(tag, 3, 16'h0);
      for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 120) gen.add_noise(ev, l);
      ev.word_gap_percent = 20;
      ev.word_gap_max = 3;
      send_next(ev);
      while (tag_words[0][tag] < 40 + 10 * f && cycle < start + 20000) @(posedge clk);
      reg_write(`TAK_R_CTRL, 32'h3);
      wait_flush_done();
      wait_sent();
      clocks(30);
      random_events(urange(3, 6), 5, 0, 40);
      wait_drained(100);
    end
  endtask

  // The same cut with the hit streams held for the flush, so that the model sees every word on
  // the same side of the flush as the block: the rest of the cut event is dropped as joining
  task automatic test_cov_flush_joining(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);

    // A whole event takes the commit of the bring-up, so no cut event can take it
    random_events(1, 3, 0, 0);
    wait_drained(100);

    for (int f = 0; f < 4; f++) begin
      bit [7:0] tag = next_tag;
      longint start = cycle;
      tak_event ev = gen.random_event(tag, 3, 16'h0);
      for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 120) gen.add_noise(ev, l);
      ev.word_gap_percent = 20;
      ev.word_gap_max = 3;
      send_next(ev);
      while (tag_words[0][tag] < 40 + 10 * f && cycle < start + 20000) @(posedge clk);
      flush_datapath();
      wait_flush_done();
      random_events(urange(3, 6), 5, 0, 40);
      wait_drained(100);
    end
  endtask

  task automatic run_cov_test(string name);
    case (name)
      "cov_load_format": test_cov_load_format();
      "cov_axi_stall": test_cov_axi_stall();
      "cov_modes": test_cov_modes();
      "cov_flush_streaming": test_cov_flush_streaming();
      "cov_flush_joining": test_cov_flush_joining();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
