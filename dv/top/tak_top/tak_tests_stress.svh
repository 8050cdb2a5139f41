  // Data-path stress runs on the largest events, full windows, hostile sinks and skewed layers

  // ------------------------------------------------------------------
  // Both sinks. Each port follows its own ready pattern, decided at the
  // falling edge. In the mixed pattern each port draws a new pattern and
  // new lengths every few hundred cycles, independently of the other.
  // ------------------------------------------------------------------
  localparam int READY_FREE = 0;
  localparam int READY_TOGGLE = 1;
  localparam int READY_SPARSE = 2;
  localparam int READY_BURST = 3;
  localparam int READY_END = 4;
  localparam int READY_MIXED = 5;

  int     ready_pattern[2] = '{READY_FREE, READY_FREE};
  int     ready_drawn[2];
  int     ready_phase[2];
  int     ready_period[2];
  int     ready_left[2];
  bit     ready_stalled[2];
  int     ready_stall_max[2];
  int     ready_run_max[2];
  int     ready_switch_left[2];
  int     ready_end_min = 200;
  int     ready_end_max = 2000;
  int     ready_long_percent = 30;
  longint port_ends[2] = '{0, 0};
  longint ready_end_mark[2] = '{-1, -1};
  int     end_stalls = 0;

  always @(posedge clk) begin
    if (rst_n && m_track_tvalid && m_track_tready && m_track_tlast) port_ends[0]++;
    if (rst_n && m_mon_tvalid && m_mon_tready && m_mon_tlast) port_ends[1]++;
  end

  function automatic void draw_ready(int port);
    ready_drawn[port] = urange(READY_FREE, READY_END);
    ready_phase[port] = urange(0, 1);
    ready_period[port] = urange(2, 9);
    ready_stall_max[port] = chance(ready_long_percent) ? urange(200, 1500) : urange(1, 40);
    ready_run_max[port] = urange(1, 60);
    ready_left[port] = 0;
    ready_switch_left[port] = urange(200, 2500);
  endfunction

  function automatic bit ready_hold(int port, bit valid, bit last);
    int pattern = ready_pattern[port];
    if (pattern == READY_MIXED) begin
      if (ready_switch_left[port] == 0) draw_ready(port);
      else ready_switch_left[port]--;
      pattern = ready_drawn[port];
    end
    case (pattern)
      READY_TOGGLE: return 1'((cycle + longint'(ready_phase[port])) % 2);
      READY_SPARSE: return cycle % longint'(ready_period[port]) != 0;
      READY_BURST: begin
        if (ready_left[port] > 0) ready_left[port]--;
        else begin
          ready_stalled[port] = !ready_stalled[port];
          ready_left[port] = ready_stalled[port] ? urange(1, ready_stall_max[port]) : urange(1, ready_run_max[port]);
        end
        return ready_stalled[port];
      end
      READY_END: begin
        if (valid && last && ready_end_mark[port] != port_ends[port]) begin
          ready_end_mark[port] = port_ends[port];
          ready_left[port] = urange(ready_end_min, ready_end_max);
          end_stalls++;
        end
        if (ready_left[port] > 0) begin
          ready_left[port]--;
          return 1;
        end
        return 0;
      end
      default: return 0;
    endcase
  endfunction

  task automatic stress_sinks();
    forever begin
      @(negedge clk);
      track_hold = ready_hold(0, m_track_tvalid, m_track_tlast);
      mon_hold = ready_hold(1, m_mon_tvalid, m_mon_tlast);
    end
  endtask

  // ------------------------------------------------------------------
  // Progress watchdog. A cycle counts as idle when words are owed (a hit
  // word presented, or model words not yet seen on m_track or m_mon) and
  // no port transfers, unless a sink is holding a valid beat.
  // ------------------------------------------------------------------
  bit     progress_check = 0;
  longint progress_idle = 0;
  longint progress_worst = 0;
  longint progress_limit = 20000;

  always @(posedge clk)
    if (progress_check && rst_n) begin
      bit moved;
      bit held;
      bit owed;
      moved = (m_track_tvalid && m_track_tready) || (m_mon_tvalid && m_mon_tready) || (s_hit_tvalid & s_hit_tready) != 0;
      held = (m_track_tvalid && !m_track_tready) || (m_mon_tvalid && !m_mon_tready);
      owed = s_hit_tvalid != 0 || tak_model_track_avail() > 0 || tak_model_mon_avail() > 0 || tak_model_blocked() >= 0;
      if (moved || held || !owed) progress_idle = 0;
      else progress_idle++;
      if (progress_idle > progress_worst) progress_worst = progress_idle;
      if (progress_idle == progress_limit)
        $fatal(1, "TEST FAILED: no progress for %0d cycles at cycle %0d (%0d m_track and %0d m_mon words expected, s_hit tvalid %02x tready %02x)",
               progress_limit, cycle, tak_model_track_avail(), tak_model_mon_avail(), s_hit_tvalid, s_hit_tready);
    end

  task automatic stress_start(int pattern);
    void'($value$plusargs("progress_limit=%d", progress_limit));
    ready_pattern = '{pattern, pattern};
    draw_ready(0);
    draw_ready(1);
    hit_ready_check = 1;
    progress_check = 1;
    fork
      stress_sinks();
    join_none
  endtask

  // The counters as the model has them, which end_checks compares with the block
  function automatic int unsigned model_counter(int k);
    return tak_model_reg_read(32'h100 + 4 * k);
  endfunction

  task automatic stress_summary(string name);
    ready_pattern = '{READY_FREE, READY_FREE};
    wait_drained(200);
    $display("%s: %0d roads on m_mon, %0d end-event stalls, longest idle %0d cycles, s_hit tready low in %0d lane-cycles with a FIFO possibly full",
             name, road_log.size(), end_stalls, progress_worst, hit_ready_full);
    $display("%s: events %0d, dropped %0d, hits %0d, roads fired %0d, kept %0d, unfit %0d, combinations %0d, tracks %0d",
             name, model_counter(0), model_counter(1), model_counter(2), model_counter(4), model_counter(5),
             model_counter(6), model_counter(7), model_counter(8));
    $display("%s: events flagged HIT_CAP %0d, SS_RANGE %0d, ROAD_HITS %0d, COMB_CAP %0d, FIT_SAT %0d", name,
             model_counter(10 + `TAK_F_HIT_CAP), model_counter(10 + `TAK_F_SS_RANGE), model_counter(10 + `TAK_F_ROAD_HITS),
             model_counter(10 + `TAK_F_COMB_CAP), model_counter(10 + `TAK_F_FIT_SAT));
  endtask

  // ------------------------------------------------------------------
  // Hits on the regular module tables: superstrip ss is module ss / 2048,
  // strip ss % 2048, with 16 coordinates per strip. Patterns stay below
  // superstrip 12288 and noise above it, so noise fires nothing.
  // ------------------------------------------------------------------
  function automatic void strip_hit(tak_event ev, int layer, bit [15:0] ss, int offset);
    ev.add(layer, 8'(ss >> 11), 16'(-16384 + ((int'(ss) % 2048) << 4) + offset));
  endfunction

  function automatic void quiet_noise(tak_event ev, int layer);
    strip_hit(ev, layer, 16'(urange(12288, 14335)), urange(0, 15));
  endfunction

  // Module 7, which stress_big takes out of the sector
  function automatic void outside_noise(tak_event ev, int layer);
    strip_hit(ev, layer, 16'(urange(14336, 16383)), urange(0, 15));
  endfunction

  function automatic void unique_tables();
    tables.regular_modules(8);
    for (int a = 0; a < PATTERNS; a++)
      for (int l = 0; l < 8; l++) tables.pattern[a][18 * l +: 16] = 16'((a % 512) * 16 + l * 2 + 100);
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  // Layers each pattern is planted on, all by default
  bit [7:0] fire_mask[4096];

  // One hit per distinct layer word of the given patterns, so that shared
  // words do not multiply the combinations
  function automatic void plant_words(tak_event ev, int addresses[$]);
    bit seen[int];
    foreach (addresses[i])
      for (int l = 0; l < 8; l++)
        if (fire_mask[addresses[i]][l]) begin
          bit [15:0] ss = tables.pattern[addresses[i]][18 * l +: 16];
          if (!seen.exists(l * 65536 + int'(ss))) begin
            seen[l * 65536 + int'(ss)] = 1;
            strip_hit(ev, l, ss, urange(0, 15));
          end
        end
  endfunction

  // ------------------------------------------------------------------
  // Largest events. On the grid bank pattern a takes strip a % 256 on the
  // even layers and a / 2 on the odd ones, so 256 hits per layer fire all
  // 512 patterns of a bank, and no two patterns share more than four
  // layer words. Module 7 is out of the sector, so its hits count toward
  // the hit cap but are not stored, and the stored hits close up.
  // ------------------------------------------------------------------
  function automatic bit [15:0] grid_ss(int index);
    return 16'(4096 + 8 * index);
  endfunction

  function automatic void grid_tables();
    tables.regular_modules(8);
    for (int l = 0; l < 8; l++) tables.module_entry[l * 256 + 7][`TAK_MT_IN_SECTOR] = 1'b0;
    for (int a = 0; a < PATTERNS; a++)
      for (int l = 0; l < 8; l++)
        tables.pattern[a][18 * l +: 16] = grid_ss(l % 2 == 0 ? a % 256 : (a % 512) / 2);
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  function automatic tak_event blank_event(bit [7:0] tag);
    tak_event ev = new(tag);
    return ev;
  endfunction

  // Every grid strip once per layer in random order, after some noise,
  // and with hits outside the sector spread among them
  function automatic tak_event grid_event(bit [7:0] tag, int noise_first, int outside = 0);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      int order[$];
      for (int i = 0; i < 256 + outside; i++) order.push_back(i);
      order.shuffle();
      repeat (noise_first) quiet_noise(ev, l);
      foreach (order[i])
        if (order[i] < 256) strip_hit(ev, l, grid_ss(order[i]), urange(0, 15));
        else outside_noise(ev, l);
    end
    return ev;
  endfunction

  // Roads whose hits come last in a layer filled to exactly 256 hits, so
  // that they carry hit indices up to 255. counts[l] hits per layer and
  // road, 0 for a layer the road misses.
  function automatic tak_event deep_event(bit [7:0] tag, int addresses[$], int counts[8]);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      int own = counts[l] * addresses.size();
      repeat (256 - own) quiet_noise(ev, l);
      foreach (addresses[r])
        for (int h = 0; h < counts[l]; h++)
          strip_hit(ev, l, tables.pattern[addresses[r]][18 * l +: 16], h);
    end
    return ev;
  endfunction

  // Many roads of a few combinations each, for a small combination cap
  function automatic tak_event capped_event(bit [7:0] tag, int roads);
    tak_event ev = new(tag);
    int addresses[$];
    for (int a = 0; a < PATTERNS; a++) addresses.push_back(a);
    addresses.shuffle();
    for (int r = 0; r < roads; r++)
      for (int l = 0; l < 8; l++)
        strip_hit(ev, l, tables.pattern[addresses[r]][18 * l +: 16], l < 2 ? r % 16 : 0);
    for (int r = 0; r < roads; r++)
      for (int l = 0; l < 2; l++)
        strip_hit(ev, l, tables.pattern[addresses[r]][18 * l +: 16], 15 - r % 16);
    ev.shuffle_hits();
    return ev;
  endfunction

  task automatic test_stress_big(); /*verilator no_inline_task*/
    int full[8] = '{2, 2, 2, 2, 2, 2, 2, 2};
    int addresses[$];
    max_cycles = 3000000;
    grid_tables();
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 0, 0), mode1(16'h0, 256), 8000);

    // Every pattern fires, three events back to back, then with 44 hits
    // over the cap on every layer
    repeat (3) send_next(grid_event(next_tag, 0));
    send_next(grid_event(next_tag, 44));
    send_next(blank_event(next_tag));

    // Three full roads of 256 combinations at a cap of 256, hits at indices 250 to 255
    addresses = '{urange(0, 170), urange(171, 340), urange(341, 511)};
    send_next(deep_event(next_tag, addresses, full));

    // Majority roads of 3 x 3 x 2^5 = 288 combinations, cut at 256
    for (int k = 0; k < 2; k++) begin
      int counts[8] = '{2, 2, 2, 2, 2, 2, 2, 2};
      int missing = urange(0, 7);
      counts[missing] = 0;
      counts[(missing + 1 + urange(0, 2)) % 8] = 3;
      counts[(missing + 4 + urange(0, 3)) % 8] = 3;
      addresses = '{urange(0, 511)};
      send_next(deep_event(next_tag, addresses, counts));
    end

    // Ten hits of a road on one layer, trimmed to eight, and the 16-hit limit
    begin
      int counts[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
      counts[urange(0, 7)] = 10;
      addresses = '{urange(0, 511)};
      send_next(deep_event(next_tag, addresses, counts));
      counts = '{3, 3, 3, 3, 1, 1, 3, 3};
      addresses = '{urange(0, 255), urange(256, 511)};
      send_next(deep_event(next_tag, addresses, counts));
    end

    // Every road at a cap of 3 and then 1
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 3, 0), mode1(16'h0, 256), 1, next_tag);
    send_next(capped_event(next_tag, 120));
    send_next(capped_event(next_tag, 16));
    commit(mode0(7, 8'h0, 1, 0, 0, 1, 1, 0), mode1(16'h0, 255), 1, next_tag);
    send_next(capped_event(next_tag, 120));
    send_next(grid_event(next_tag, 3));

    // Hits outside the sector among the grid hits, within the cap and beyond it
    send_next(grid_event(next_tag, 0, 40));
    send_next(grid_event(next_tag, 10, 200));

    // Hit cap register above 256, monitor off, then both contexts full again
    commit(mode0(7, 8'h0, 1, 0, 1, 0, 0, 0), mode1(16'h0, 400), 1, next_tag);
    send_next(grid_event(next_tag, 60));
    send_next(grid_event(next_tag, 0));
    commit(mode0(8, 8'h0, 1, 1, 1, 1, 0, 4), mode1(16'h0, 256), 1, next_tag);
    repeat (2) send_next(grid_event(next_tag, 0));
    send_next(deep_event(next_tag, addresses, full));
    stress_summary("stress_big");
  endtask

  // ------------------------------------------------------------------
  // Road warrior window. Pairs of patterns at address gaps around 64 hold
  // the same words, or one holds the words of the other on one layer
  // fewer, in both orders, and chains of three drop each other in turn.
  // Each event fires a run of addresses, so that the position gaps are
  // close to the address gaps.
  // ------------------------------------------------------------------
  function automatic void make_subset(int part, int whole);
    int layer;
    do layer = urange(0, 7); while (!fire_mask[whole][layer]);
    tables.pattern[part] = tables.pattern[whole];
    tables.pattern[part][18 * layer +: 16] = 16'(9000 + 2 * part);
    fire_mask[part] = fire_mask[whole];
    fire_mask[part][layer] = 1'b0;
  endfunction

  int rw_relations = 0;

  function automatic void rw_tables();
    int gaps[$] = '{1, 2, 31, 62, 63, 64, 65, 100};
    bit taken[512];
    unique_tables();
    foreach (fire_mask[a]) fire_mask[a] = 8'hFF;
    foreach (gaps[g])
      for (int kind = 0; kind < 4; kind++)
        for (int copy = 0; copy < 2; copy++) begin
          int first = -1;
          int gap = gaps[g];
          for (int tries = 0; tries < 200 && first < 0; tries++) begin
            int a = urange(0, 511 - 2 * gap);
            if (!taken[a] && !taken[a + gap] && !taken[a + 2 * gap]) first = a;
          end
          if (first >= 0) begin
            taken[first] = 1;
            taken[first + gap] = 1;
            case (kind)
              0: make_subset(first + gap, first);
              1: make_subset(first, first + gap);
              2: tables.pattern[first + gap] = tables.pattern[first];
              default: begin
                taken[first + 2 * gap] = 1;
                make_subset(first + gap, first);
                make_subset(first + 2 * gap, first + gap);
              end
            endcase
            rw_relations++;
          end
        end
  endfunction

  task automatic test_stress_rw(); /*verilator no_inline_task*/
    int events = 60;
    void'($value$plusargs("events=%d", events));
    max_cycles = 400000 + 20000 * events;
    rw_tables();
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 1, 0), mode1(16'h0, 256), 8000);
    $display("stress_rw: %0d pattern relations", rw_relations);
    for (int i = 0; i < events; i++) begin
      tak_event ev = new(next_tag);
      int size = urange(64, 250);
      int start = urange(0, 512 - size);
      int keep = i % 3 == 0 ? 100 : urange(70, 98);
      int addresses[$];
      if (i == events / 2) commit(mode0(7, 8'h0, 1, 0, 1, 1, 1, 0), mode1(16'h0, 256), 1, next_tag);
      for (int a = start; a < start + size; a++) if (chance(keep)) addresses.push_back(a);
      plant_words(ev, addresses);
      for (int l = 0; l < 8; l++) repeat (urange(0, 4)) quiet_noise(ev, l);
      ev.shuffle_hits();
      send_next(ev);
      if (chance(20)) send_next(blank_event(next_tag));
      while (queued_words() > 500) @(posedge clk);
    end
    stress_summary("stress_rw");
  endtask

  // ------------------------------------------------------------------
  // Duplicate removal window. The eight patterns of a family share their
  // words on layers 0 to 5, so their roads select the same hits there,
  // and own words on layers 6 and 7. Hits on one strip often have equal
  // coordinates, and sector 0 has zero residual rows and offsets, so its
  // chi-square is 0 for every track and every comparison is a tie.
  // ------------------------------------------------------------------
  function automatic void dedup_tables();
    tables.regular_modules(8);
    for (int f = 0; f < 8; f++)
      for (int j = 0; j < 8; j++) begin
        int a = 8 * f + j;
        for (int l = 0; l < 8; l++)
          tables.pattern[a][18 * l +: 16] = l < 6 ? 16'(f * 64 + l * 2 + 100) : 16'(2000 + a * 16 + l * 2);
        tables.sector[a] = 8'(urange(0, 3));
      end
    tables.sectors_used = 4;
    tables.cset[0] = tables.make_cset(11, 10, 10, 17, 2000);
    tables.cset[0][431:0] = 0;
    tables.cset[0][1192 +: 54] = 0;
    for (int s = 1; s < 4; s++) tables.cset[s] = tables.make_cset(11, urange(8, 14), 10, 17, 2000);
  endfunction

  function automatic void tied_hits(tak_event ev, int layer, bit [15:0] ss, int count);
    int offset = urange(0, 15);
    bit same = chance(60);
    for (int h = 0; h < count; h++) strip_hit(ev, layer, ss, same ? offset : urange(0, 15));
  endfunction

  function automatic tak_event dedup_event(bit [7:0] tag);
    tak_event ev = new(tag);
    int family = urange(0, 7);
    int members[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int roads = urange(3, 6);
    members.shuffle();
    for (int l = 0; l < 6; l++) tied_hits(ev, l, tables.pattern[8 * family][18 * l +: 16], urange(1, 2));
    for (int r = 0; r < roads; r++) begin
      int a = 8 * family + members[r];
      int missing = chance(25) ? urange(6, 7) : -1;
      for (int l = 6; l < 8; l++)
        if (l != missing) tied_hits(ev, l, tables.pattern[a][18 * l +: 16], urange(1, 2));
    end
    for (int l = 0; l < 8; l++) repeat (urange(0, 3)) quiet_noise(ev, l);
    ev.shuffle_hits();
    return ev;
  endfunction

  task automatic test_stress_dedup(); /*verilator no_inline_task*/
    int shares[$] = '{7, 6, 3, 1, 8, 5};
    max_cycles = 2000000;
    dedup_tables();
    stress_start(READY_MIXED);
    bring_up(64, mode0(7, 8'h0, 1, 1, 1, 1, 0, 7), mode1(16'h0, 256), 8000);
    foreach (shares[p]) begin
      int cap = p == 5 ? 37 : 0;
      if (p > 0) commit(mode0(7, 8'h0, 1, chance(50), 1, chance(80), cap, shares[p]), mode1(16'h0, 256), 1, next_tag);
      repeat (15) send_next(dedup_event(next_tag));
      while (queued_words() > 300) @(posedge clk);
    end
    stress_summary("stress_dedup");
  endtask

  // ------------------------------------------------------------------
  // Long bursts of back-to-back events, both sinks mixed: events without
  // hits, noise alone, roads that fire but give no track, heavy events,
  // and repeats of the last heavy event so that both contexts fire the
  // same patterns. Now and then 20 to 60 events without hits follow each
  // other. The mode changes by tag every 30 events.
  // ------------------------------------------------------------------
  function automatic bit [31:0] burst_mode0();
    bit [7:0] required = 0;
    if (chance(25)) required[urange(0, 7)] = 1'b1;
    return mode0(urange(6, 8), required, 1, chance(50), chance(70), chance(85), chance(20) ? 0 : urange(1, 24),
                 chance(40) ? 0 : urange(3, 8));
  endfunction

  function automatic bit [31:0] burst_mode1();
    return mode1(chance(50) ? 16'h0 : 16'($urandom), chance(80) ? 256 : urange(4, 40));
  endfunction

  // Sink phases of the burst runs, 30 events each
  task automatic burst_sinks(int phase);
    case (phase % 5)
      0: begin
        ready_pattern = '{READY_TOGGLE, READY_TOGGLE};
        ready_phase = '{phase / 5 % 2, 0};
      end
      1: ready_pattern = '{READY_END, READY_END};
      2: begin
        ready_pattern = '{READY_TOGGLE, READY_BURST};
        ready_stall_max[1] = 1500;
        ready_run_max[1] = 30;
      end
      3: begin
        ready_pattern = '{READY_END, READY_SPARSE};
        ready_period[1] = 7;
      end
      default: ready_pattern = '{READY_MIXED, READY_MIXED};
    endcase
    $display("cycle %0d: sink phase %0d, patterns %0d and %0d", cycle, phase % 5, ready_pattern[0], ready_pattern[1]);
  endtask

  task automatic test_stress_burst(); /*verilator no_inline_task*/
    int events = 400;
    tak_event heavy = new(0);
    void'($value$plusargs("events=%d", events));
    max_cycles = 300000 + 8000 * events;
    random_tables(1);
    gen.noise_max = 24;
    gen.parity_error_permille = 3;
    gen.upstream_percent = 2;
    ready_end_min = 50;
    ready_end_max = 800;
    stress_start(READY_MIXED);
    bring_up(PATTERNS, burst_mode0(), mode1(16'h0, 256), 8000);
    for (int i = 0; i < events; i++) begin
      tak_event ev;
      int kind = urange(0, 9);
      if (i % 30 == 29) commit(burst_mode0(), burst_mode1(), 1, next_tag);
      if (i % 30 == 0) burst_sinks(i / 30);
      case (kind)
        0, 1: ev = new(next_tag);
        2: begin
          ev = new(next_tag);
          for (int l = 0; l < 8; l++) repeat (urange(1, 30)) gen.add_noise(ev, l);
        end
        3: begin
          bit [7:0] mask = 8'hFF;
          ev = new(next_tag);
          mask[urange(0, 7)] = 1'b0;
          mask[urange(0, 7)] = 1'b0;
          repeat (urange(1, 4)) gen.plant(ev, urange(0, PATTERNS - 1), mask, 1, 2, shadow1[15:0]);
          ev.shuffle_hits();
        end
        4: begin
          ev = new(next_tag);
          for (int l = 0; l < 8; l++) ev.hits[l] = heavy.hits[l];
        end
        default: begin
          ev = gen.random_event(next_tag, urange(4, 12), shadow1[15:0]);
          heavy = ev;
        end
      endcase
      send_next(ev);
      if (chance(3)) repeat (urange(20, 60)) send_next(blank_event(next_tag));
      while (queued_words() > 600) @(posedge clk);
    end
    stress_summary("stress_burst");
  endtask

  // ------------------------------------------------------------------
  // Skewed layers. Events are sent every 100 to 400 cycles. In each one a
  // few layers start 100 to 700 cycles after the others, in an order
  // drawn per event, and some end with a long pause before their tlast,
  // so early layers run several events ahead of late ones. One event in
  // five has 100 to 200 more hits per layer, enough to fill the FIFOs of
  // the early layers while a late one is awaited. The timeout is off or
  // long enough never to expire, and the model is told of no cut.
  // ------------------------------------------------------------------
  task automatic test_stress_skew(); /*verilator no_inline_task*/
    int events = 300;
    int timeout = 0;
    longint start;
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("timeout=%d", timeout));
    max_cycles = 300000 + 6000 * events;
    random_tables(1);
    gen.noise_max = 20;
    gen.parity_error_permille = 3;
    ready_end_min = 50;
    ready_end_max = 600;
    ready_long_percent = 10;
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), timeout);
    start = cycle;
    for (int i = 0; i < events; i++) begin
      tak_event ev = gen.random_event(next_tag, urange(0, 8), 16'h0);
      int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      int late = urange(2, 5);
      int step = urange(20, 140);
      order.shuffle();
      if (chance(20)) for (int l = 0; l < 8; l++) repeat (urange(100, 200)) gen.add_noise(ev, l);
      for (int k = 0; k < 8; k++) begin
        int l = order[k];
        if (i % 4 == 3) ev.start_gap[l] = k * step;
        else ev.start_gap[l] = k < 8 - late ? urange(0, 20) : urange(100, 700);
      end
      repeat (urange(0, 3)) ev.end_gap[urange(0, 7)] = urange(100, 600);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 6;
      while (cycle < start) @(posedge clk);
      send_next(ev);
      start += urange(100, 400);
    end
    stress_summary("stress_skew");
  endtask

  // ------------------------------------------------------------------
  // Pattern loads between events. The packets are queued while run is
  // set and must wait, then go in once run is clear: patterns that fired
  // get new words or are cleared, some land in address holes, and
  // sectors and a constant set change. In every second round run is set
  // again in the middle of the packets, which must wait for the next stop.
  // The next events plant both the old and the new words.
  // ------------------------------------------------------------------
  task automatic test_stress_reload(); /*verilator no_inline_task*/
    bit [143:0] old_words[$];
    int fired[$];
    max_cycles = 2000000;
    unique_tables();
    foreach (fire_mask[a]) fire_mask[a] = 8'hFF;
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    for (int round = 0; round < 12; round++) begin
      load_beat_t beats[$];
      longint queued_at;

      // Events on a set of patterns, with the old words of the last reload
      fired.delete();
      repeat (40) fired.push_back(urange(0, PATTERNS - 1));
      for (int i = 0; i < 6; i++) begin
        tak_event ev = new(next_tag);
        int chosen[$];
        repeat (urange(3, 15)) chosen.push_back(fired[urange(0, fired.size() - 1)]);
        plant_words(ev, chosen);
        foreach (old_words[w])
          if (chance(50)) for (int l = 0; l < 8; l++) strip_hit(ev, l, old_words[w][18 * l +: 16], urange(0, 15));
        for (int l = 0; l < 8; l++) repeat (urange(0, 5)) quiet_noise(ev, l);
        ev.shuffle_hits();
        send_next(ev);
      end

      // New words, cleared patterns, holes, sectors and one constant set
      old_words.delete();
      fired.shuffle();
      for (int k = 0; k < 16; k++) begin
        int a = fired[k];
        old_words.push_back(tables.pattern[a]);
        if (k % 4 == 3) tables.pattern[a] = 0;
        else for (int l = 0; l < 8; l++) tables.pattern[a][18 * l +: 16] = 16'(urange(0, 12000));
        tables.pack_patterns(beats, a, 1);
      end
      for (int k = 0; k < 3; k++) begin
        int hole = urange(PATTERNS, 4095);
        tables.pattern[hole] = tables.pattern[fired[k]];
        tables.pack_patterns(beats, hole, 1);
      end
      for (int k = 0; k < 8; k++) begin
        int a = fired[k];
        tables.sector[a] = 8'(urange(0, tables.sectors_used - 1));
        tables.pack_sectors(beats, a, 1);
      end
      begin
        int s = urange(0, tables.sectors_used - 1);
        tables.cset[s] = tables.make_cset(11, urange(8, 14), 10, 17, 2000);
        tables.pack_csets(beats, s, 1);
      end
      foreach (beats[i]) load_queue.push_back(beats[i]);
      queued_at = cycle;
      wait_sent();
      clocks(urange(0, 200));
      if (load_queue.size() + int'(load_valid) < beats.size())
        sb.error($sformatf("round %0d: %0d load beats taken with run set", round,
                           beats.size() - load_queue.size() - int'(load_valid)));
      wait_drained(50);
      set_run_quiet(0);

      // In odd rounds run is set again with the packet half taken, and
      // events run on the tables as far as they are loaded
      if (round % 2 == 1) begin
        bit [31:0] status;
        while (load_queue.size() > beats.size() / 2) @(posedge clk);
        set_run_quiet(1);
        reg_read(`TAK_R_STATUS, status);
        $display("round %0d: run set with %0d of %0d load beats left, load packet %0s", round,
                 load_queue.size() + int'(load_valid), beats.size(), status[3] ? "open" : "closed");
        for (int i = 0; i < 3; i++) begin
          tak_event ev = new(next_tag);
          plant_words(ev, fired);
          ev.shuffle_hits();
          send_next(ev);
        end
        wait_drained(50);
        set_run_quiet(0);
      end
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      $display("round %0d: %0d load beats, queued at cycle %0d and taken by cycle %0d", round, beats.size(),
               queued_at, cycle);
      set_run_quiet(1);

      // The new words at once
      begin
        tak_event ev = new(next_tag);
        plant_words(ev, fired);
        ev.shuffle_hits();
        send_next(ev);
      end
    end
    stress_summary("stress_reload");
  endtask

  // ------------------------------------------------------------------
  // Full-scale coordinates on every layer with recovery on. Module 0 maps
  // the whole coordinate range at two units per strip, module 1 starts at
  // +32767 and module 2 ends one short of it, so their edge hits fall out
  // of range. Patterns take the strips of the extremes, and most roads
  // miss one layer and are restored with constants that saturate.
  // ------------------------------------------------------------------
  function automatic bit [15:0] edge_ss(bit [15:0] coord);
    return 16'((int'($signed(coord)) + 32768) >> 1);
  endfunction

  task automatic test_stress_fullscale(); /*verilator no_inline_task*/
    bit [15:0] edges[$] = '{16'h7FFF, 16'h8000, 16'h7FFE, 16'h8001, 16'h7FFD, 16'h8002};
    max_cycles = 1500000;
    tables.modules_per_layer = 3;
    for (int l = 0; l < 8; l++) begin
      tables.module_entry[l * 256] = tables.make_module(-32768, 1, 0, 32768, 1, 1);
      tables.module_entry[l * 256 + 1] = tables.make_module(32767, 0, 40000, 4, 1, 1);
      tables.module_entry[l * 256 + 2] = tables.make_module(-32768, 0, 0, 65535, 1, 1);
      for (int m = 0; m < 3; m++) tables.module_loaded[l * 256 + m] = 1;
    end
    for (int a = 0; a < 96; a++)
      for (int l = 0; l < 8; l++)
        tables.pattern[a][18 * l +: 16] = chance(85) ? edge_ss(edges[urange(0, edges.size() - 1)]) : 16'($urandom);
    tables.random_sectors(96, 8);
    for (int s = 0; s < 8; s++)
      tables.cset[s] = s < 5 ? tables.make_cset(17, urange(0, 6), 0, 6, 131071) : tables.make_cset(14, 10, 8, 14, 5000);
    stress_start(READY_MIXED);
    bring_up(96, mode0(7, 8'h0, 1, 1, 1, 1, 0, 0), mode1(16'h0, 256), 8000);
    for (int i = 0; i < 150; i++) begin
      tak_event ev = new(next_tag);
      if (i == 75) commit(mode0(7, 8'h0, 1, 1, 1, 1, 40, 3), mode1(16'h0, 256), 1, next_tag);
      repeat (urange(1, 3)) begin
        int a = urange(0, 95);
        int missing = chance(75) ? urange(0, 7) : -1;
        for (int l = 0; l < 8; l++)
          if (l != missing) begin
            bit [15:0] ss = tables.pattern[a][18 * l +: 16];
            repeat (urange(1, 2)) ev.add(l, 8'd0, 16'(2 * int'(ss) - 32768 + urange(0, 1)));
          end
      end
      for (int l = 0; l < 8; l++) begin
        if (chance(40)) ev.add(l, 8'd1, chance(50) ? 16'h7FFF : 16'h8000);
        if (chance(40)) ev.add(l, 8'd2, chance(50) ? 16'h7FFF : 16'h7FFE);
      end
      ev.shuffle_hits();
      send_next(ev);
    end
    stress_summary("stress_fullscale");
  endtask

  // ------------------------------------------------------------------
  // Every road at the combination cap. Every layer carries two hits on the
  // strips 4096 and 4097 with a don't-care width of 2, and each of the 512
  // patterns picks per layer one of six words that match both: strip 4096
  // to 4099 with don't-care 3, or 4096 and 4097 with don't-care 1. The
  // words differ, so no road drops another, and all 512 roads have 256
  // combinations, 131,072 in all, which is above what COMBS and TRACKS
  // can count.
  // ------------------------------------------------------------------
  function automatic void variant_tables();
    bit taken[longint];
    tables.regular_modules(8);
    for (int a = 0; a < PATTERNS; a++) begin
      longint key;
      do begin
        key = 0;
        for (int l = 0; l < 8; l++) begin
          int variant = urange(0, 5);
          key = key * 6 + variant;
          tables.pattern[a][18 * l +: 18] = variant < 4 ? {2'b11, 16'(4096 + variant)} : {2'b01, 16'(4096 + variant - 4)};
        end
      end while (taken.exists(key));
      taken[key] = 1;
    end
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  // counts[l] hits per layer on the two strips
  function automatic tak_event variant_event(bit [7:0] tag, int counts[8]);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      for (int h = 0; h < counts[l]; h++) strip_hit(ev, l, 16'(4096 + h % 2), urange(0, 15));
      repeat (urange(0, 6)) quiet_noise(ev, l);
    end
    ev.shuffle_hits();
    return ev;
  endfunction

  task automatic test_stress_combs(); /*verilator no_inline_task*/
    int two[8] = '{2, 2, 2, 2, 2, 2, 2, 2};
    int majority[8] = '{3, 2, 2, 0, 2, 2, 2, 3};
    int three[8] = '{2, 2, 2, 2, 2, 2, 2, 3};
    int one[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    max_cycles = 3000000;
    progress_limit = 400000;
    variant_tables();
    stress_start(READY_MIXED);
    ready_long_percent = 5;
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 100, 0), mode1(16'hAAAA, 256), 8000);

    // 512 roads cut at 100 combinations, then 131,072 combinations of
    // which duplicate removal keeps a few, so that COMBS saturates alone
    send_next(variant_event(next_tag, two));
    send_next(blank_event(next_tag));
    commit(mode0(7, 8'h0, 1, 0, 1, 1, 0, 1), mode1(16'hAAAA, 256), 1, next_tag);
    send_next(variant_event(next_tag, two));

    // Majority roads of 288 and trimmed roads of 17 hits, all cut
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 3, 0), mode1(16'hAAAA, 256), 1, next_tag);
    send_next(variant_event(next_tag, majority));
    send_next(variant_event(next_tag, three));
    send_next(variant_event(next_tag, one));

    // Over 65,535 dropped words in one event at a hit cap of 0
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 0, 0), mode1(16'hAAAA, 0), 1, next_tag);
    begin
      tak_event ev = new(next_tag);
      for (int l = 0; l < 8; l++) repeat (8200) quiet_noise(ev, l);
      send_next(ev);
    end
    commit(mode0(7, 8'h0, 1, 1, 1, 1, 0, 0), mode1(16'hAAAA, 256), 1, next_tag);
    send_next(variant_event(next_tag, one));
    stress_summary("stress_combs");
  endtask

  // ------------------------------------------------------------------
  // Repeated superstrips on the same bank. Up to 256 hits of a layer sit
  // on the strips 4096 to 4099, all on one strip or spread over them, so
  // every road takes the newest eight of a long run of equal strips and
  // trims them to 16 hits. Hits on 4098 and 4099 alone miss the words
  // with don't-care 1, and a hit cap below 256 cuts the run.
  // ------------------------------------------------------------------
  function automatic tak_event repeat_event(bit [7:0] tag, int shape);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      int count = shape == 3 ? urange(1, 20) : 256;
      for (int h = 0; h < count; h++)
        case (shape)
          0: strip_hit(ev, l, 16'd4096, h % 16);
          1: strip_hit(ev, l, 16'(4096 + urange(0, 3)), urange(0, 15));
          2: strip_hit(ev, l, 16'(4096 + h % 2), 15 - h % 16);
          default: strip_hit(ev, l, 16'(4098 + urange(0, 1)), urange(0, 15));
        endcase
    end
    return ev;
  endfunction

  task automatic test_stress_repeat(); /*verilator no_inline_task*/
    max_cycles = 1500000;
    variant_tables();
    stress_start(READY_MIXED);
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 2, 0), mode1(16'hAAAA, 256), 8000);
    for (int round = 0; round < 4; round++) begin
      if (round > 0)
        commit(mode0(urange(6, 7), 8'h0, 1, chance(50), 1, 1, urange(1, 4), chance(50) ? 0 : urange(3, 7)),
               mode1(16'hAAAA, round == 2 ? urange(100, 200) : 256), 1, next_tag);
      for (int shape = 0; shape < 4; shape++) send_next(repeat_event(next_tag, shape));
    end
    stress_summary("stress_repeat");
  endtask

  // One event sends 131,072 tracks, more than TRACKS holds, with both sinks free
  task automatic test_stress_tracks(); /*verilator no_inline_task*/
    int two[8] = '{2, 2, 2, 2, 2, 2, 2, 2};
    int one[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    max_cycles = 1000000;
    variant_tables();
    stress_start(READY_FREE);
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 0, 1, 0, 0, 0), mode1(16'hAAAA, 256), 8000);
    send_next(variant_event(next_tag, two));
    send_next(variant_event(next_tag, one));
    stress_summary("stress_tracks");
  endtask

  function automatic bit stress_test(string name);
    return name.len() > 7 && name.substr(0, 6) == "stress_";
  endfunction

  task automatic run_stress_test(string name);
    case (name)
      "stress_big": test_stress_big();
      "stress_rw": test_stress_rw();
      "stress_dedup": test_stress_dedup();
      "stress_burst": test_stress_burst();
      "stress_skew": test_stress_skew();
      "stress_reload": test_stress_reload();
      "stress_fullscale": test_stress_fullscale();
      "stress_combs": test_stress_combs();
      "stress_tracks": test_stress_tracks();
      "stress_repeat": test_stress_repeat();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
