// Runs of tb_tak_chain, selected by +test=NAME

  bit [7:0] next_tag = 0;
  bit [7:0] commit_tag[CHIPS];
  longint   rate_start = 0;
  bit       link_staller = 0;

  task automatic send_next(tak_event ev, longint not_before = 0); /*verilator no_inline_task*/
    send(ev, not_before);
    next_tag = ev.tag + 1;
  endtask

  // A new commit may wait for the last one only once the event it names
  // has been queued, or the wait would never end
  function automatic bit may_commit(int c);
    bit [7:0] ahead = next_tag - commit_tag[c];
    return !commit_open[c] || (ahead >= 1 && ahead <= 127);
  endfunction

  task automatic commit_tagged(int c, bit [31:0] m0, bit [31:0] m1, bit [7:0] tag); /*verilator no_inline_task*/
    commit(c, m0, m1, 1, tag);
    commit_tag[c] = tag;
  endtask

  // Mode sets for the chain runs, always with eight layers
  function automatic bit [31:0] chain_mode0();
    int threshold = chance(5) ? 9 : urange(5, 8);
    bit [7:0] required = 0;
    if (chance(25)) required[urange(0, 7)] = 1'b1;
    return mode0(threshold, required, 1, chance(50), chance(60), chance(75), chance(20) ? 0 : urange(1, 24),
                 chance(30) ? 0 : urange(4, 8));
  endfunction

  function automatic bit [31:0] chain_mode1();
    bit [15:0] dcw = chance(50) ? 16'h0 : 16'($urandom);
    int cap = chance(80) ? 256 : (chance(50) ? urange(2, 40) : urange(257, 511));
    return mode1(dcw, cap);
  endfunction

  function automatic bit [31:0] plain_mode0(bit bitmap_en = 1, bit mon_en = 1);
    return mode0(6, 8'h0, 1, bitmap_en, 1, mon_en, 16, 0);
  endfunction

  task automatic plain_bring_up(int chain_timeout); /*verilator no_inline_task*/
    bit [31:0] m0[CHIPS] = '{plain_mode0(), plain_mode0()};
    bit [31:0] m1[CHIPS] = '{mode1(16'h0, 256), mode1(16'h0, 256)};
    bring_up(m0, m1, 8000, chain_timeout);
  endtask

  task automatic plain_events(int count, int planted, int gap_max); /*verilator no_inline_task*/
    repeat (count) begin
      tak_event ev = chain_event(next_tag, urange(0, planted), urange(0, planted), 16'h0, 16'h0);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 4;
      send_next(ev, cycle + urange(0, gap_max));
      while (queued_words() > 300) @(posedge clk);
    end
  endtask

  // One event at a time, so that a flush or stop finds at most one event
  // on the lanes
  task automatic paced_event(int planted0, int planted1); /*verilator no_inline_task*/
    tak_event ev = chain_event(next_tag, planted0, planted1, 16'h0, 16'h0);
    wait_sent();
    send_next(ev);
  endtask

  task automatic read_chain_status(int c, output bit [31:0] value); /*verilator no_inline_task*/
    reg_read(c, `TAK_R_CHAIN_STATUS, value);
  endtask

  // Chip 1 takes its upstream again once the merge takes an upstream item
  // of the event being merged. Its m_mon is held while both frames come in,
  // so that the upstream frame is there before the local end-event word
  // reaches the merge.
  task automatic rejoin(int tries); /*verilator no_inline_task*/
    bit [31:0] status;
    for (int i = 0; i < tries; i++) begin
      longint ends = mon_ends[0];
      read_chain_status(1, status);
      if (!status[`TAK_CHS_LOST]) return;
      mon_hold = 1;
      paced_event(2, 8);
      while (mon_ends[0] == ends || link_queue.size() > 0 || link_valid) @(posedge clk);
      clocks(20);
      mon_hold = 0;
      wait_drained(50);
    end
    read_chain_status(1, status);
    if (status[`TAK_CHS_LOST]) error($sformatf("chip 1 still has its upstream lost after %0d events", tries));
  endtask

  function automatic longint fault_total();
    longint total = 0;
    for (int f = 0; f < 5; f++) total += merged_faults[f];
    return total;
  endfunction

  task automatic expect_no_chain_faults(longint faults_before, string when);
    if (fault_total() != faults_before)
      error($sformatf("%s: %0d merged end-event words on chip 1 with chain faults (form %0d tag %0d timeout %0d count %0d lost %0d in all)",
                      when, fault_total() - faults_before, merged_faults[0], merged_faults[1], merged_faults[2],
                      merged_faults[3], merged_faults[4]));
  endtask

  // Flush of one chip with the lanes held between words and its outputs
  // held still, so that the model takes the flush in the cycle it takes
  // effect and knows the beat each port holds. The outputs are let go once
  // it has, and the rest of every open event is sent afterwards.
  task automatic flush_chip(int c); /*verilator no_inline_task*/
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    track_hold[c] = 1;
    if (c == 0) link_block = 1;
    else mon_hold = 1;
    clocks(200);
    flush_exact[c] = 1;
    reg_write(c, `TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run[c]});
    flush_exact[c] = 0;
    clocks(urange(20, 100));
    track_hold[c] = 0;
    if (c == 0) link_block = 0;
    else mon_hold = 0;
    wait_status(c, 2, 0);
    deliver_tails();
  endtask

  task automatic link_stalls(int percent, int longest); /*verilator no_inline_task*/
    while (link_staller) begin
      clocks(urange(100, 2000));
      if (chance(percent)) begin
        link_hold = 1;
        clocks(urange(20, longest));
        link_hold = 0;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Rate traffic of the one-chip rate runs: four groups of 128 patterns,
  // one group hit per event, 64 hits per layer, 16 superstrips of 4 hits
  // on layer 2. Chip 1 holds the groups at other addresses with another
  // superstrip order, so that the same hits fire 128 other roads there.
  // ------------------------------------------------------------------
  localparam int RATE_A = 2;

  function automatic int rate_index(int c, int road, int layer);
    if (c == 0) return layer == RATE_A ? road % 16 : road / 2;
    return layer == RATE_A ? (road + 3) % 16 : (road / 2 + 13 * layer) % 64;
  endfunction

  function automatic bit [15:0] rate_ss(int group, int index);
    return 16'(group * 1024 + index * 8 + 8);
  endfunction

  function automatic void rate_tables(); /*verilator no_inline_task*/
    for (int c = 0; c < CHIPS; c++) begin
      tables[c].regular_modules(8);
      for (int g = 0; g < 4; g++)
        for (int r = 0; r < 128; r++) begin
          int address = (c == 0 ? g : (g + 1) % 4) * 128 + r;
          tables[c].pattern[address] = 0;
          for (int l = 0; l < 8; l++) tables[c].pattern[address][18 * l +: 16] = rate_ss(g, rate_index(c, r, l));
        end
      tables[c].random_sectors(PATTERNS, 8);
    end
    tables[0].random_csets(8, 11);
    share_tables();
  endfunction

  function automatic tak_event rate_event(bit [7:0] tag, int group); /*verilator no_inline_task*/
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      int strips = l == RATE_A ? 16 : 64;
      int per_strip = l == RATE_A ? 4 : 1;
      for (int i = 0; i < strips; i++) begin
        bit [15:0] ss = rate_ss(group, i);
        int offsets[$];
        for (int k = 0; k < 16; k++) offsets.push_back(k);
        offsets.shuffle();
        for (int h = 0; h < per_strip; h++)
          ev.add(l, 8'(ss >> 11), 16'(-16384 + ((int'(ss) % 2048) << 4) + offsets[h]));
      end
    end
    ev.shuffle_hits();
    return ev;
  endfunction

  // Events at 400 kHz on average, Poisson, from rate_start on
  task automatic rate_traffic(int events); /*verilator no_inline_task*/
    for (int i = 0; i < events; i++) begin
      real u = real'($urandom) / 4294967296.0;
      send_next(rate_event(next_tag, urange(0, 3)), rate_start);
      rate_start += longint'(-900.0 * $ln(1.0 - u));
      while (queued_words() > 1000) @(posedge clk);
    end
  endtask

  function automatic bit [31:0] rate_mode0();
    return mode0(8, 8'h0, 1, 1, 1, 1, 16, 6);
  endfunction

  task automatic rate_bring_up(int chain_timeout); /*verilator no_inline_task*/
    bit [31:0] m0[CHIPS] = '{rate_mode0(), rate_mode0()};
    bit [31:0] m1[CHIPS] = '{mode1(16'h0, 256), mode1(16'h0, 256)};
    rate_tables();
    bring_up(m0, m1, 1024, chain_timeout);
  endtask

  // ------------------------------------------------------------------
  // Runs
  // ------------------------------------------------------------------

  // Random events with both sides of the link, chip 0's m_track and chip
  // 1's outputs stalling, and mode sets that differ between the chips
  task automatic test_random(); /*verilator no_inline_task*/
    int events = 300;
    bit [31:0] m0[CHIPS] = '{chain_mode0(), chain_mode0()};
    bit [31:0] m1[CHIPS] = '{chain_mode1(), chain_mode1()};
    int commits[CHIPS] = '{0, 0};
    void'($value$plusargs("events=%d", events));
    max_cycles = 50000 + 500 * events;
    chain_tables(40);
    gen[0].parity_error_permille = 2;
    gen[0].upstream_percent = 2;
    track_ready_percent = '{urange(60, 95), urange(60, 95)};
    mon_ready_percent = urange(60, 95);
    link_capacity = urange(2, 64);
    link_ready_percent = urange(70, 95);
    link_gap_percent = urange(5, 30);
    boundary_stall_percent = 5;
    boundary_stall_min = 20;
    boundary_stall_max = 400;
    bring_up(m0, m1, 8000, 200000);
    link_staller = 1;
    fork
      link_stalls(30, 600);
    join_none

    for (int i = 0; i < events; i++) begin
      tak_event ev;
      if (chance(15)) begin
        int which = urange(0, 2);
        for (int c = 0; c < CHIPS; c++)
          if ((which == c || which == 2) && may_commit(c)) begin
            commit_tagged(c, chain_mode0(), chain_mode1(), next_tag + 8'(urange(1, 3)));
            commits[c]++;
          end
      end
      ev = chain_event(next_tag, urange(0, 8), urange(0, 8), shadow1[0][15:0], shadow1[1][15:0]);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 4;
      send_next(ev, cycle + urange(0, 200));
      while (queued_words() > 300) @(posedge clk);
    end
    link_staller = 0;
    wait_drained(300);
    $display("random: %0d events, %0d and %0d commits, link capacity %0d, %0d upstream and %0d local road words merged",
             events, commits[0], commits[1], link_capacity, upstream_roads_seen, local_roads_seen);
    if (upstream_roads_seen == 0 || local_roads_seen == 0)
      error("random: chip 1 merged no road words of one of the chips");
    if (mon_ends[1] < events) error($sformatf("random: %0d merged end-event words for %0d events", mon_ends[1], events));
  endtask

  // Monitor and bitmap enable of chip 0 change between events, and chip 1
  // must still get an end-event word for every event
  task automatic test_mon_toggle(); /*verilator no_inline_task*/
    int events = 120;
    bit [31:0] sticky;
    int changes = 0;
    void'($value$plusargs("events=%d", events));
    max_cycles = 50000 + 1000 * events;
    chain_tables(20);
    plain_bring_up(3000);
    for (int i = 0; i < events; i++) begin
      tak_event ev = chain_event(next_tag, urange(0, 6), urange(0, 6), 16'h0, 16'h0);
      if (i % 10 == 0) ev = new(next_tag);
      send_next(ev, cycle + urange(0, 400));
      if (may_commit(0)) begin
        commit_tagged(0, plain_mode0(chance(50), chance(50)), mode1(16'h0, 256), next_tag);
        changes++;
      end
      while (queued_words() > 200) @(posedge clk);
    end
    wait_drained(300);
    $display("mon_toggle: %0d events, %0d mode changes on chip 0", events, changes);
    expect_no_chain_faults(0, "mon_toggle");
    reg_read(1, `TAK_R_STICKY, sticky);
    if (sticky[`TAK_F_CHAIN] != 0) error($sformatf("mon_toggle: chip 1 STICKY %08x has chain flags", sticky));
    expect_reg(1, 12'(`TAK_R_COUNTER0 + 4 * (`TAK_C_CHAIN_FLAG0 + `TAK_CF_TIMEOUT)), 0, 32'hFFFF_FFFF,
               "FLAG_CHAIN_2 (timeouts)");
    if (mon_ends[1] != events) error($sformatf("mon_toggle: %0d merged end-event words for %0d events", mon_ends[1], events));
  endtask

  // Chip 0 held in port reset for longer than the chain timeout under rate
  // traffic, from the middle of a monitor frame, then configured again
  task automatic test_upstream_reset(); /*verilator no_inline_task*/
    int events = 120;
    longint faults_before;
    bit [31:0] status;
    void'($value$plusargs("events=%d", events));
    max_cycles = 100000 + 1500 * events;
    rate_bring_up(1500);
    count_backpressure = 1;
    rate_start = cycle + 50;
    fork
      rate_traffic(events);
    join_none

    while (next_tag < 30 || mon_open_words[0] < 5) @(posedge clk);
    $display("cycle %0d: chip 0 reset with %0d words of event %0d on its m_mon", cycle, mon_open_words[0], mon_open_tag[0]);
    port_reset(0, 3000);
    configure(0, rate_mode0(), mode1(16'h0, 256), 1024, chain_setting(0, 0, 1), 4096);
    set_run_quiet(0, 1);
    for (int i = 0; i < 200; i++) begin
      read_chain_status(1, status);
      if (!status[`TAK_CHS_LOST]) break;
      clocks(300);
    end
    if (status[`TAK_CHS_LOST]) error($sformatf("upstream_reset: chip 1 CHAIN_STATUS %08x, never rejoined", status));
    $display("cycle %0d: chip 1 rejoined, faults form %0d tag %0d timeout %0d count %0d lost %0d", cycle,
             merged_faults[0], merged_faults[1], merged_faults[2], merged_faults[3], merged_faults[4]);
    clocks(2000);
    faults_before = fault_total();
    wait fork;
    wait_drained(300);
    count_backpressure = 0;
    expect_no_chain_faults(faults_before, "upstream_reset after the rejoin");
    if (merged_faults[`TAK_CF_TIMEOUT] == 0 || merged_faults[`TAK_CF_LOST] == 0)
      error($sformatf("upstream_reset: %0d events closed by the timeout and %0d as lost, expected both", merged_faults[2],
                      merged_faults[4]));
    $display("upstream_reset: s_hit tready low in %0d lane-cycles on chip 1, s_chain tready low in %0d cycles",
             hit_backpressure[1], chain_backpressure);
    if (hit_backpressure[1] != 0) error($sformatf("upstream_reset: chip 1 s_hit tready low in %0d lane-cycles", hit_backpressure[1]));
  endtask

  // Every word on the link late by hundreds of cycles, within the timeout,
  // then one frame held past a shorter timeout
  task automatic test_late(); /*verilator no_inline_task*/
    longint ends;
    max_cycles = 100000;
    chain_tables(10);
    plain_bring_up(1000);
    link_capacity = 4096;

    link_delay = 300;
    plain_events(30, 6, 1500);
    wait_drained(100);
    expect_no_chain_faults(0, "late by 300 cycles with a timeout of 1000");
    link_delay = 0;

    reg_write(1, `TAK_R_CHAIN_TIMEOUT, 300);
    link_hold = 1;
    ends = mon_ends[1];
    paced_event(4, 4);
    while (mon_ends[1] == ends) @(posedge clk);
    $display("cycle %0d: event %0d closed on chip 1 with its upstream held", cycle, next_tag - 1);
    ends = mon_ends[1];
    paced_event(4, 4);
    while (mon_ends[1] == ends) @(posedge clk);
    $display("cycle %0d: event %0d closed on chip 1 with its upstream held", cycle, next_tag - 1);
    clocks(500);
    reg_write(1, `TAK_R_CHAIN_TIMEOUT, 1000);
    link_hold = 0;
    rejoin(5);
    plain_events(10, 6, 1500);
    wait_drained(100);
    if (merged_faults[`TAK_CF_TIMEOUT] == 0 || merged_faults[`TAK_CF_LOST] == 0)
      error($sformatf("late: %0d events closed by the timeout and %0d as lost, expected both", merged_faults[2],
                      merged_faults[4]));
  endtask

  // Chips started in either order, and CHAIN rewritten between a stop and a
  // restart while chip 1 still merges an event
  task automatic test_start_order(); /*verilator no_inline_task*/
    bit [31:0] m0 = plain_mode0();
    bit [31:0] m1 = mode1(16'h0, 256);
    longint faults_before;
    longint ends;
    max_cycles = 100000;
    chain_tables(10);
    power_up(8);
    fork
      configure(0, m0, m1, 8000, chain_setting(0, 0, 1), 1000);
      configure(1, m0, m1, 8000, chain_setting(1, 1, 0), 1000);
    join

    // Upstream first: chip 1 drops its s_chain words until it runs
    set_run_quiet(0, 1);
    plain_events(6, 6, 300);
    wait_drained(100);
    set_run_quiet(1, 1);
    plain_events(10, 6, 300);
    wait_drained(100);
    expect_no_chain_faults(0, "upstream started first");

    // Downstream first: chip 1 waits, times out and marks its upstream lost
    set_run_quiet(0, 0);
    set_run_quiet(1, 0);
    wait_drained(100);
    faults_before = fault_total();
    set_run_quiet(1, 1);
    plain_events(4, 6, 300);
    wait_drained(100);
    if (merged_faults[`TAK_CF_TIMEOUT] == 0 || merged_faults[`TAK_CF_LOST] == 0)
      error("start_order: chip 1 started first closed no event by the timeout or as lost");
    set_run_quiet(0, 1);
    rejoin(5);
    faults_before = fault_total();
    plain_events(10, 6, 300);
    wait_drained(100);
    expect_no_chain_faults(faults_before, "downstream started first, after the rejoin");

    // New chip IDs between a stop and a restart, with chip 1 waiting for the
    // upstream frame of the event in flight. The second restart drops the
    // upstream enable of chip 1 and the third sets it again.
    reg_write(1, `TAK_R_CHAIN_TIMEOUT, 200000);
    for (int round = 0; round < 3; round++) begin
      int ids[3][CHIPS] = '{'{5, 12}, '{7, 1}, '{7, 1}};
      link_hold = 1;
      ends = sb[1].end_words;
      paced_event(4, 4);
      while (sb[1].end_words == ends) @(posedge clk);
      clocks(100);
      set_run_quiet(1, 0);
      set_run_quiet(0, 0);
      chip_id[0] = ids[round][0];
      chip_id[1] = ids[round][1];
      reg_write(0, `TAK_R_CHAIN, chain_setting(0, 0, 1));
      reg_write(1, `TAK_R_CHAIN, chain_setting(1, round != 1, 0));
      check_reg(1, `TAK_R_CHAIN_STATUS, 32'h3FF, "CHAIN_STATUS before the restart");
      if (round == 1) begin
        set_run_quiet(0, 1);
        set_run_quiet(1, 1);
      end else begin
        set_run_quiet(1, 1);
        set_run_quiet(0, 1);
      end
      check_reg(1, `TAK_R_CHAIN_STATUS, 32'h3FF, "CHAIN_STATUS after the restart");
      link_hold = 0;
      plain_events(8, 6, 300);
      wait_drained(100);
    end
  endtask

  // Flush of chip 0 with its m_mon frame open: the flushed end-event word
  // reaches chip 1 with the count of the words sent
  task automatic test_upstream_flush(); /*verilator no_inline_task*/
    bit [31:0] sticky;
    longint flushed;
    max_cycles = 60000;
    chain_tables(10);
    plain_bring_up(200000);
    plain_events(4, 4, 100);
    wait_drained(100);
    for (int round = 0; round < 3; round++) begin
      flushed = link_flushed_ends;
      paced_event(14, 3);
      while (mon_open_words[0] < 3 + 2 * round) @(posedge clk);
      link_block = 1;
      $display("cycle %0d: chip 0 flushed with %0d words of event %0d sent", cycle, mon_open_words[0], mon_open_tag[0]);
      flush_chip(0);
      paced_event(4, 4);
      paced_event(4, 4);
      wait_drained(100);
      $display("upstream_flush: round %0d, %0d flushed end-event words on the link", round, link_flushed_ends - flushed);
    end
    if (link_flushed_ends == 0) error("upstream_flush: no flushed end-event word reached chip 1, so the count check never ran");
    if (merged_flushed == 0) error("upstream_flush: chip 1 merged no flushed upstream end-event word");
    reg_read(1, `TAK_R_STICKY, sticky);
    if (sticky[`TAK_F_CHAIN_LSB + `TAK_CF_COUNT]) error($sformatf("upstream_flush: chip 1 STICKY %08x has CHAIN_COUNT", sticky));
    if (merged_faults[`TAK_CF_COUNT] != 0) error("upstream_flush: chip 1 found a count fault");
  endtask

  // Flush of chip 1 between frames, with an upstream frame open on s_chain,
  // and with its own m_mon frame open
  task automatic test_downstream_flush(); /*verilator no_inline_task*/
    bit [31:0] status;
    longint faults_before;
    max_cycles = 60000;
    chain_tables(10);
    plain_bring_up(200000);
    link_capacity = 64;
    plain_events(4, 4, 100);
    wait_drained(100);

    // Between frames
    flush_chip(1);
    faults_before = fault_total();
    plain_events(6, 6, 200);
    wait_drained(100);
    expect_no_chain_faults(faults_before, "downstream_flush between frames");

    // Upstream frame open on s_chain: the rest of it is dropped
    for (int round = 0; round < 2; round++) begin
      paced_event(10, 4);
      while (chain_open_words < 3 + round) @(posedge clk);
      link_hold = 1;
      clocks(4);
      read_chain_status(1, status);
      if (!status[`TAK_CHS_OPEN]) error($sformatf("downstream_flush: CHAIN_STATUS %08x with an upstream frame open", status));
      flush_chip(1);
      link_hold = 0;
      paced_event(4, 4);
      paced_event(4, 4);
      wait_drained(100);
      read_chain_status(1, status);
      if (status[`TAK_CHS_OPEN]) error($sformatf("downstream_flush: CHAIN_STATUS %08x after the frame ended", status));
    end

    // Chip 1's own merged frame open on m_mon
    for (int round = 0; round < 2; round++) begin
      longint flushed = merged_flushed;
      paced_event(6, 8);
      while (mon_open_words[1] < 2 + 2 * round) @(posedge clk);
      mon_hold = 1;
      flush_chip(1);
      paced_event(4, 4);
      wait_drained(100);
      if (merged_flushed == flushed) error("downstream_flush: chip 1 closed no merged frame as flushed");
    end
  endtask

  // Chip 1 stopped while chip 0 runs: every s_chain word is taken, dropped
  // and counted as idle
  task automatic test_downstream_stopped(); /*verilator no_inline_task*/
    longint accepted;
    bit [31:0] drops;
    max_cycles = 60000;
    chain_tables(10);
    plain_bring_up(4096);
    plain_events(6, 6, 200);
    wait_drained(100);
    set_run_quiet(1, 0);
    wait_drained(100);
    reg_write(1, `TAK_R_CTRL, 32'h4);
    clocks(4);
    accepted = chain_accepted;
    count_backpressure = 1;
    plain_events(20, 8, 300);
    wait_drained(100);
    count_backpressure = 0;
    reg_read(1, `TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS, drops);
    $display("downstream_stopped: %0d words sent on the link, CHAIN_IDLE_DROPS %0d", chain_accepted - accepted, drops);
    if (longint'(drops) != chain_accepted - accepted)
      error($sformatf("downstream_stopped: CHAIN_IDLE_DROPS %0d for %0d words sent by chip 0", drops, chain_accepted - accepted));
    if (chain_accepted == accepted) error("downstream_stopped: chip 0 sent nothing while chip 1 was stopped");
    if (chain_backpressure != 0) error($sformatf("downstream_stopped: s_chain tready low in %0d cycles", chain_backpressure));
    set_run_quiet(1, 1);
    plain_events(10, 6, 200);
  endtask

  // Port reset of one chip in traffic, each chip in turn, with a word on its
  // s_chain and a register read waiting for the first cycle after it
  task automatic reset_alone(int c); /*verilator no_inline_task*/
    int id;
    bit [31:0] expected;
    longint started = cycle;
    while (queued_words() < 100) @(posedge clk);
    if (c == 1) begin
      link_hold = 1;
      while (link_queue.size() < 4 && cycle < started + 20000) @(posedge clk);
    end
    reset_request[c] = urange(4, 12);
    while (reset_left[c] == 0) @(posedge clk);
    clocks(1);
    if (c == 1) link_hold = 0;
    else begin
      head_data <= monitor_parity(32'h8000_0000 | 32'(next_tag));
      head_last <= 1'b1;
      head_valid <= 1'b1;
    end
    id = axi_submit(c, 0, `TAK_R_CHAIN_TIMEOUT, 0);
    while (reset_left[c] != 0) @(posedge clk);
    axi_wait(id);
    use_chip(c);
    expected = tak_model_reg_read({20'h0, `TAK_R_CHAIN_TIMEOUT});
    $display("chip %0d: reset released at cycle %0d, read accepted at %0d, s_chain word at %0d", c,
             reset_release_cycle[c], axi_accept_cycle[id], chain_first_accept[c]);
    if (axi_result[id] != expected)
      error($sformatf("chip %0d CHAIN_TIMEOUT read in the first cycle after the reset gives %08x, model %08x", c,
                      axi_result[id], expected));
    if (chain_first_accept[c] != reset_release_cycle[c])
      error($sformatf("chip %0d s_chain took its waiting word at cycle %0d, the reset ended at %0d", c,
                      chain_first_accept[c], reset_release_cycle[c]));

    // The link stops for the count, because a read sees only the words taken
    // three or more cycles before it
    link_hold = 1;
    clocks(8);
    check_reg(c, `TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS, 32'hFFFF_FFFF, "CHAIN_IDLE_DROPS after the reset");
    link_hold = 0;
    configure(c, plain_mode0(), mode1(16'h0, 256), 8000, chain_setting(c, c == 1, c == 0), 2000);
    set_run_quiet(c, 1);
  endtask

  task automatic test_reset_one(); /*verilator no_inline_task*/
    max_cycles = 100000;
    chain_tables(10);
    plain_bring_up(2000);
    track_ready_percent = '{80, 80};
    mon_ready_percent = 80;
    link_capacity = 64;
    for (int c = CHIPS - 1; c >= 0; c--) begin
      fork
        plain_events(40, 6, 300);
      join_none
      reset_alone(c);
      wait fork;
      wait_drained(100);
      rejoin(5);
      plain_events(6, 6, 300);
      wait_drained(100);
    end
  endtask

  // The rate case on two chips with bitmaps: chip 1's m_track latency, no
  // backpressure on s_hit or s_chain, and the queue peaks of the last link
  task automatic test_rate(); /*verilator no_inline_task*/
    int events = 300;
    longint sorted[$];
    longint p99;
    bit [31:0] level[CHIPS];
    void'($value$plusargs("events=%d", events));
    max_cycles = 200000 + 1200 * events;
    rate_bring_up(4096);
    count_backpressure = 1;
    rate_start = cycle + 50;
    rate_traffic(events);
    wait_drained(200);
    count_backpressure = 0;
    for (int c = 0; c < CHIPS; c++) reg_read(c, `TAK_R_CHAIN_LEVEL, level[c]);

    sorted = latencies;
    sorted.sort();
    p99 = sorted.size() > 0 ? sorted[(99 * sorted.size() + 99) / 100 - 1] : 0;
    $display("chain_rate: %0d events, chip 1 m_track p99 latency %0d cycles (%0.2f us), max %0d cycles; backpressure s_hit %0d and %0d lane-cycles, s_chain %0d cycles; CHAIN_LEVEL chip 1 local %0d upstream %0d, chip 0 local %0d",
             sorted.size(), p99, real'(p99) / 360.0, sorted.size() > 0 ? sorted[sorted.size() - 1] : 0,
             hit_backpressure[0], hit_backpressure[1], chain_backpressure, level[1][`TAK_CHL_LOCAL],
             level[1][`TAK_CHL_UP], level[0][`TAK_CHL_LOCAL]);
    if (sorted.size() != events) error($sformatf("rate: %0d latencies for %0d events", sorted.size(), events));
    for (int c = 0; c < CHIPS; c++) begin
      use_chip(c);
      if (tak_model_reg_read(32'h114) != 128 * events)
        error($sformatf("rate: chip %0d keeps %0d roads over %0d events", c, tak_model_reg_read(32'h114), events));
    end
    if (upstream_roads_seen != 128 * events || local_roads_seen != 128 * events)
      error($sformatf("rate: chip 1 merged %0d upstream and %0d local road words over %0d events", upstream_roads_seen,
                      local_roads_seen, events));
    if (p99 >= 2160) error($sformatf("rate: 99th-percentile latency %0d cycles, limit 2160", p99));
    if (hit_backpressure[0] != 0 || hit_backpressure[1] != 0) error("rate: s_hit tready went low with a word waiting");
    if (chain_backpressure != 0) error("rate: s_chain tready went low with a word waiting");
  endtask

  task automatic run_chain_test(string name);
    case (name)
      "chain_random": test_random();
      "chain_mon_toggle": test_mon_toggle();
      "chain_upstream_reset": test_upstream_reset();
      "chain_late": test_late();
      "chain_start_order": test_start_order();
      "chain_upstream_flush": test_upstream_flush();
      "chain_downstream_flush": test_downstream_flush();
      "chain_downstream_stopped": test_downstream_stopped();
      "chain_reset_one": test_reset_one();
      "chain_rate": test_rate();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
