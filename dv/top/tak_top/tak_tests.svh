// Test cases of tb_tak_top, selected by +test=NAME

  // Toy detector module tables and constant sets, when the case files exist
  function automatic bit toy_modules();
    int fd = $fopen("dv/tests/cases/toy_modules.txt", "r");
    string line;
    int most = 0;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      int layer, module_id, origin, shift, base, count, in_sector, valid;
      bit [63:0] word;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d %d %d %h", layer, module_id, origin, shift, base, count,
                  in_sector, valid, word) != 9) continue;
      tables.module_entry[layer * 256 + module_id] = word[53:0];
      tables.module_loaded[layer * 256 + module_id] = 1;
      if (module_id + 1 > most) most = module_id + 1;
    end
    $fclose(fd);
    tables.modules_per_layer = most;
    return most > 0;
  endfunction

  function automatic bit toy_constants();
    int fd = $fopen("dv/tests/cases/toy_constants.txt", "r");
    string line;
    int sets = 0;
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0 && sets < 256) begin
      string rest = line;
      if (line.len() == 0 || line[0] == "#") continue;
      for (int w = 0; w < 24; w++) begin
        bit [63:0] word;
        int start = w * 17;
        if (start + 16 > line.len()) break;
        void'($sscanf(line.substr(start, start + 15), "%h", word));
        tables.cset[sets][64 * w +: 64] = word;
      end
      sets++;
    end
    $fclose(fd);
    tables.sectors_used = sets;
    return sets > 0;
  endfunction

  // Random tables over a small superstrip space, or the toy detector's
  // modules and constants under a random bank
  function automatic void random_tables(bit toy = 0); /*verilator no_inline_task*/
    bit toy_set = toy && toy_modules();
    if (!toy_set) tables.random_modules(16, 4000);
    tables.random_bank(PATTERNS, 5, 30, 25);
    if (NUM_BANKS > 1) begin
      for (int a = 0; a < PATTERNS; a++) if (!chance(12)) tables.pattern[a] = 0;
      tables.mark_used(PATTERNS, 1);
      gen.sparse = 1;
    end
    if (toy && toy_constants()) begin
      tables.random_sectors(PATTERNS, tables.sectors_used);
      $display("toy detector modules %0s, constants for %0d sectors", toy_set ? "loaded" : "missing",
               tables.sectors_used);
    end else begin
      tables.random_sectors(PATTERNS, 8);
      tables.random_csets(8, 11);
    end
  endfunction

  function automatic void clear_tag(bit [7:0] tag);
    for (int l = 0; l < 8; l++) begin
      tag_words[l][tag] = 0;
      tag_ended[l][tag] = 0;
    end
  endfunction

  function automatic bit layers_reached(bit [7:0] tag, int words);
    for (int l = 0; l < 8; l++) if (tag_words[l][tag] < words) return 0;
    return 1;
  endfunction

  task automatic send_next(tak_event ev, longint not_before = 0); /*verilator no_inline_task*/
    clear_tag(ev.tag);
    send(ev, not_before);
    next_tag = ev.tag + 1;
  endtask

  // A word already presented stays presented, so the wait for the lanes to
  // go quiet is bounded: input FIFOs may be full behind stalled outputs
  task automatic flush_datapath();
    longint start = cycle;
    hit_hold = 1;
    while (hit_valid.or() != 0 && cycle < start + 200) @(posedge clk);
    reg_write(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run});
    fork
      deliver_tails();
      wait_flush_done();
    join
  endtask

  // Clear sticky flags and counters with the block idle, in the block and
  // in the model, so that later checks start from known values
  task automatic clear_status();
    wait_drained(100);
    reg_write(`TAK_R_STICKY, 32'hFFFF_FFFF);
    reg_write(`TAK_R_CTRL, {29'h0, 1'b1, 1'b0, tb_run});
  endtask

  // ------------------------------------------------------------------
  // Rate bank. Four groups of 128 patterns on disjoint superstrips (group g,
  // index i gives superstrip g*1024 + 8i). Each event hits every pattern of
  // one group, so exactly 128 roads fire, all on eight layers. With the
  // extra hits on one layer (A), A carries 16 superstrips of 4 hits and the
  // other layers 64 superstrips of 1 hit: road r takes superstrip r%16 on A
  // and r/2 elsewhere, so it has 4 x 1 = 4 combinations. With two layers
  // (A, B), both carry 32 superstrips of 2 hits: road r takes r%32 on A,
  // (r/4)%32 on B and r/2 elsewhere, giving 2 x 2 = 4 combinations. Both
  // use 64 hits per layer, and roads 2k and 2k+1 always differ on A.
  // ------------------------------------------------------------------
  localparam int RATE_A = 2;
  localparam int RATE_B = 5;

  function automatic int rate_index(bit two_layers, int road, int layer);
    if (layer == RATE_A) return two_layers ? road % 32 : road % 16;
    if (two_layers && layer == RATE_B) return (road / 4) % 32;
    return road / 2;
  endfunction

  function automatic bit [15:0] rate_ss(int group, int index);
    return 16'(group * 1024 + index * 8 + 8);
  endfunction

  // On several banks road r of a group goes to bank r % NUM_BANKS, so
  // every event fires roads in every bank
  function automatic int rate_address(int group, int road);
    if (NUM_BANKS == 1) return group * 128 + road;
    return (road % NUM_BANKS) * 512 + group * (128 / NUM_BANKS) + road / NUM_BANKS;
  endfunction

  function automatic void rate_tables(bit two_layers);
    tables.regular_modules(8);
    for (int g = 0; g < 4; g++)
      for (int r = 0; r < 128; r++) begin
        int address = rate_address(g, r);
        tables.pattern[address] = 0;
        for (int l = 0; l < 8; l++)
          tables.pattern[address][18 * l +: 16] = rate_ss(g, rate_index(two_layers, r, l));
      end
    if (NUM_BANKS > 1) tables.mark_used(PATTERNS, 0);
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  function automatic void add_strip_hits(tak_event ev, int layer, bit [15:0] ss, int count);
    int offsets[$];
    for (int i = 0; i < 16; i++) offsets.push_back(i);
    offsets.shuffle();
    for (int h = 0; h < count; h++)
      ev.add(layer, 8'(ss >> 11), 16'(-16384 + ((int'(ss) % 2048) << 4) + offsets[h]));
  endfunction

  function automatic tak_event rate_event(bit [7:0] tag, bit two_layers, int group);
    tak_event ev = new(tag);
    for (int l = 0; l < 8; l++) begin
      int strips = 64;
      int per_strip = 1;
      if (l == RATE_A) begin
        strips = two_layers ? 32 : 16;
        per_strip = two_layers ? 2 : 4;
      end else if (two_layers && l == RATE_B) begin
        strips = 32;
        per_strip = 2;
      end
      for (int i = 0; i < strips; i++) add_strip_hits(ev, l, rate_ss(group, i), per_strip);
    end
    ev.shuffle_hits();
    return ev;
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------
  task automatic test_smoke(); /*verilator no_inline_task*/
    int roads[$];
    int expected[$] = '{17, 3, 511, 200};
    tak_event ev;
    max_cycles = 60000 + 20 * PATTERNS;
    if (NUM_BANKS > 1) expected = '{17, 3, 511, 200, 512, 2600, 4095};
    tables.regular_modules(8);
    foreach (expected[i]) begin
      int address = expected[i];
      for (int l = 0; l < 8; l++)
        tables.pattern[address][18 * l +: 16] = address < 512 ? 16'(address * 16 + l * 2 + 100) : 16'(address * 3 + l * 2);
      tables.sector[address] = 8'(i);
    end
    if (NUM_BANKS > 1) tables.mark_used(PATTERNS, 0);
    if (!toy_constants()) begin
      tables.sectors_used = 4;
      tables.random_csets(4, 11);
    end
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1024);

    // One full road, an empty event, two roads (one with two hits on layer
    // 0), a majority road, and noise alone
    ev = new(0);
    gen.plant(ev, 17, 8'hFF, 1, 1, 0);
    send_next(ev);
    ev = new(1);
    send_next(ev);
    ev = new(2);
    gen.plant(ev, 3, 8'hFF, 1, 1, 0);
    gen.plant(ev, 3, 8'h01, 1, 1, 0);
    gen.plant(ev, 511, 8'hFF, 1, 1, 0);
    send_next(ev);
    ev = new(3);
    gen.plant(ev, 200, 8'hFE, 1, 1, 0);
    send_next(ev);
    ev = new(4);
    for (int l = 0; l < 8; l++) ev.add(l, 8'd7, 16'h7FF0);
    send_next(ev);
    if (NUM_BANKS > 1) begin
      ev = new(5);
      for (int i = 4; i < expected.size(); i++) gen.plant(ev, expected[i], 8'hFF, 1, 1, 0);
      send_next(ev);
    end
    wait_drained();

    if (road_log.size() != expected.size())
      sb.error($sformatf("smoke: %0d roads seen, %0d planted", road_log.size(), expected.size()));
    else foreach (expected[i])
      if (road_log[i] != expected[i]) sb.error($sformatf("smoke: road %0d is %0d, planted %0d", i, road_log[i], expected[i]));
    if (sb.end_words != next_tag) sb.error($sformatf("smoke: %0d end-event words for %0d events", sb.end_words, next_tag));
  endtask

  // Mode sets with every field drawn, for six or eight layers
  function automatic bit [31:0] any_mode0(bit eight);
    int layers = eight ? 8 : 6;
    int threshold = chance(6) ? urange(0, 15) : urange(layers - 2, layers);
    bit [7:0] required = 0;
    if (chance(30)) required = 8'($urandom) & 8'($urandom) & 8'($urandom);
    return mode0(threshold, required, eight, chance(50), chance(60), chance(80),
                 chance(15) ? 0 : urange(1, 24), chance(30) ? 0 : urange(1, 8));
  endfunction

  function automatic bit [31:0] any_mode1();
    bit [15:0] dcw = chance(40) ? 16'h0 : 16'($urandom);
    int cap = 256;
    if (chance(25)) cap = chance(20) ? urange(0, 3) : (chance(50) ? urange(4, 40) : urange(257, 511));
    return mode1(dcw, cap);
  endfunction

  // Commit without waiting for an earlier one to be taken
  task automatic commit_now(bit [31:0] m0, bit [31:0] m1, bit by_tag, bit [7:0] tag);
    if (chance(85)) reg_write(`TAK_R_MODE0, m0);
    if (chance(85)) reg_write(`TAK_R_MODE1, m1);
    reg_write(`TAK_R_COMMIT, {23'h0, by_tag, tag});
    if (verbose) $display("cycle %0d: commit %0d, by tag %0d, tag %0d", cycle, sb.commits.size(), by_tag, tag);
  endtask

  task automatic read_commit_reg();
    int id = axi_submit(0, `TAK_R_COMMIT, 0);
    axi_wait(id);
    sb.note_commit_read(axi_accept_cycle[id], axi_result[id]);
  endtask

  // Patterns written into address holes, each with the address it would
  // overwrite if the hole wrapped
  bit [143:0] hole_words[$];
  int         hole_addresses[$];

  task automatic load_holes();
    load_beat_t beats[$];
    int candidates[$];
    if (PATTERNS < 4096) candidates = '{PATTERNS + 88, 1000, 4095, 4096 + 17, 65535};
    else candidates = '{4096 + 17, 4096 + 4000, 8191, 65535};
    foreach (candidates[i]) begin
      bit [143:0] word = tables.random_pattern(0);
      tables.header(beats, 0, candidates[i], 1);
      tables.data_beat(beats, word[63:0], 0);
      tables.data_beat(beats, word[127:64], 0);
      tables.data_beat(beats, {48'h0, word[143:128]}, 1);
      hole_words.push_back(word);
      hole_addresses.push_back(candidates[i]);
    end
    load(beats);
  endtask

  function automatic void plant_hole(tak_event ev, int index);
    bit [143:0] saved = tables.pattern[0];
    tables.pattern[0] = hole_words[index];
    gen.plant(ev, 0, 8'hFF, 1, 1, 0);
    tables.pattern[0] = saved;
    gen.plant(ev, hole_addresses[index] % PATTERNS, 8'hFF, 1, 1, 0);
  endfunction

  // Flush in traffic, with the outputs running. The lanes stop between
  // words, and once the flush is done the lanes inside an event send the
  // rest of it, which is dropped at the port, and every queued event is
  // dropped, so that every layer resumes at one new tag.
  task automatic flush_in_traffic();
    bit [31:0] status;
    bit [31:0] commit_value;
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    flush_prefix = 1;
    reg_write(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run});
    wait_flush_done();
    while (m_track_tvalid || m_mon_tvalid) @(posedge clk);
    clocks(2);
    flush_prefix = 0;
    sb.flush_done();
    reg_read(`TAK_R_STATUS, status);
    reg_read(`TAK_R_COMMIT, commit_value);
    sb.flush_sync(status[15:8], commit_value);
    for (int l = 0; l < 8; l++) begin
      lane_budget[l] = 0;
      if (lane_in_event[l])
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            lane_budget[l] = i + 1;
            break;
          end
    end
    hit_hold = 0;
    while (lane_budget.or() != 0 || hit_valid.or() != 0) @(posedge clk);
    foreach (hit_queue[l]) hit_queue[l].delete();
    clocks(30);
    lane_budget = '{default: -1};
  endtask

  // Random traffic with configuration changes between events and no drain:
  // commits by tag for coming events, untagged commits, commits for the
  // event being received, shadow writes while a commit is pending, late
  // layers, layers that skip an event so that the next one waits at their
  // head, words with bad and behind tags, parity and upstream errors, hit
  // cap overflows and stalls on both outputs. Any event may run with six
  // or eight layers, and layers 6 and 7 may be the longest. Now and then a
  // layer is cut by the timeout, after the block has drained, and the next
  // event's words arrive before or after its late words. Flushes come at
  // random points with the outputs running.
  localparam int PLAIN = 0;
  localparam int CUT = 1;
  localparam int FLUSH = 2;

  task automatic test_random(); /*verilator no_inline_task*/
    int events = 120;
    int timeout = 700;
    int until_change = 2;
    int plan[$];
    longint forced_start = -1;
    longint last_resume = 0;
    bit eight;
    bit [31:0] arrive_mode0;
    bit all_shapes = $test$plusargs("all_shapes");
    int flushes = 0;
    int skips = 0;
    int foreign = 0;
    int cut_behind = 0;
    void'($value$plusargs("events=%d", events));
    max_cycles = 100000 + 5000 * events;
    random_tables(1);
    gen.parity_error_permille = 3;
    gen.upstream_percent = 2;
    track_ready_percent = urange(60, 95);
    mon_ready_percent = urange(60, 95);
    boundary_stall_percent = 5;
    boundary_stall_min = 20;
    boundary_stall_max = 400;
    commit_readback = 1;
    tak_model_resolve_external(2);
    bring_up(PATTERNS, any_mode0(1), any_mode1(), timeout);
    set_run(0);
    load_holes();
    set_run(1);

    // A cut or a flush never follows another within two events
    for (int i = 0; i < events; i++) begin
      int kind = PLAIN;
      if (i >= 2 && i < events - 3 && plan[i - 1] == PLAIN && plan[i - 2] == PLAIN)
        kind = chance(6) ? CUT : (chance(3) ? FLUSH : PLAIN);
      plan.push_back(kind);
    end

    for (int i = 0; i < events; i++) begin
      bit [7:0] tag;
      tak_event ev;
      int kind = -1;
      bit first_after = (i == 0);
      bit may_skip = i + 1 < events - 1 && plan[i + 1] == PLAIN;
      longint start;

      if (plan[i] == FLUSH) begin
        while (cycle < last_resume + 1500) @(posedge clk);
        clocks(urange(0, 300));
        $display("cycle %0d: flush with event %0d next", cycle, next_tag);
        flush_in_traffic();
        flushes++;
        first_after = 1;
      end
      if (plan[i] == CUT) wait_drained(20);

      // Commits ahead of the event. The one written while it arrives is
      // drawn now, so that the event's shape can allow for it.
      tag = next_tag;
      until_change--;
      if (until_change == 0) begin
        until_change = urange(1, 4);
        kind = urange(0, 9);
      end
      case (kind)
        0, 1, 2: begin
          commit_now(any_mode0(chance(75)), any_mode1(), 1, tag + 8'(urange(0, 3)));
          if (chance(50)) reg_write(`TAK_R_MODE0, any_mode0(chance(75)));
          if (chance(50)) reg_write(`TAK_R_MODE1, any_mode1());
        end
        3, 4: commit_now(any_mode0(chance(75)), any_mode1(), 0, 8'(urange(0, 255)));
        5: begin
          commit_now(any_mode0(chance(75)), any_mode1(), 0, 0);
          commit_now(any_mode0(chance(75)), any_mode1(), chance(50), tag + 8'(urange(0, 1)));
        end
        default: ;
      endcase
      if (commit_readback && kind >= 0 && chance(40)) read_commit_reg();
      arrive_mode0 = any_mode0(chance(75));
      eight = sb.surely_eight() && (kind < 6 || kind > 8 || arrive_mode0[`TAK_M0_EIGHT] && shadow0[`TAK_M0_EIGHT]);

      ev = gen.random_event(tag, urange(0, 8), shadow1[15:0]);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 4;
      if ((eight || all_shapes) && chance(25)) repeat (urange(4, 24)) gen.add_noise(ev, urange(6, 7));
      if (plan[i] == PLAIN && forced_start < 0) begin
        if (chance(8)) ev.start_gap[urange(0, 7)] = urange(50, 350);
        if (chance(8)) ev.end_gap[urange(0, 7)] = urange(50, 350);
      end
      if (chance(6)) plant_hole(ev, urange(0, hole_addresses.size() - 1));

      // Tag faults, never in the first event after a flush, which gives the
      // expected tag from the head of the lowest layer holding a word
      if (!first_after) begin
        if (chance(5)) begin
          int l = urange(0, eight ? 7 : 5);
          while (ev.hits[l].size() < 2) gen.add_noise(ev, l);
          ev.odd_index[l] = urange(0, ev.hits[l].size() - 1);
          ev.odd_tag[l] = tag + 8'(urange(5, 127));
          foreign++;
        end
        if (chance(4)) begin
          int l = urange(0, eight ? 7 : 5);
          ev.stale_count[l] = urange(1, 2);
          ev.stale_tag[l] = tag - 8'(urange(1, 128));
          foreign++;
        end
        if (may_skip && plan[i] == PLAIN && chance(5)) begin
          ev.skip[urange(0, 7)] = 1;
          skips++;
        end
      end

      if (kind >= 6 && kind <= 8) begin
        for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 16) gen.add_noise(ev, l);
        ev.pause_index = 8;
        ev.pause_gap = urange(20, 200);
      end

      // The cut layer stops after some of its hits, or before the first or
      // only before its tlast. The next event is timed against its late words.
      if (plan[i] == CUT) begin
        int layer = urange(0, eight ? 7 : 5);
        int late_words;
        int offset;
        for (int l = 0; l < 8; l++) begin
          ev.odd_index[l] = -1;
          ev.stale_count[l] = 0;
        end
        ev.cut_layer = layer;
        ev.cut_index = urange(0, ev.hits[layer].size());
        ev.cut_resume = cycle + timeout + 800;
        late_words = ev.hits[layer].size() - ev.cut_index + 1;
        // A word of an older tag may come ahead of the late words. It is a
        // behind word and leaves the cut in place. Layers 6 and 7 are left
        // out, because in a 6-layer next event the late words behind it
        // would be dropped while that event ends, and the split of their
        // count between it and the event after cannot be predicted.
        if (layer < 6 && ev.cut_index < ev.hits[layer].size() && chance(30)) begin
          ev.odd_index[layer] = ev.cut_index;
          ev.odd_tag[layer] = tag - 8'(urange(1, 120));
          cut_behind++;
        end
        // Layers 6 and 7 may be inactive in the next event, which then
        // does not wait for the late words, so they come before it. Late
        // words in the same cycles as the next event's first words are
        // drawn with +all_shapes.
        if (layer >= 6 || chance(all_shapes ? 34 : 50)) offset = late_words + urange(40, 200);
        else if (all_shapes && chance(50)) offset = 0;
        else offset = -urange(20, 200);
        forced_start = ev.cut_resume + offset;
        last_resume = ev.cut_resume;
        sb.plan_cut(tag, layer, 1);
        if (verbose) $display("cycle %0d: event %0d cut on layer %0d after %0d hits, %0d late words from cycle %0d, next event from %0d",
                              cycle, tag, layer, ev.cut_index, late_words, ev.cut_resume, forced_start);
      end

      if (verbose) begin
        bit [7:0] skipped = 0;
        bit [7:0] stale = 0;
        bit [7:0] odd = 0;
        for (int l = 0; l < 8; l++) begin
          skipped[l] = ev.skip[l];
          stale[l] = ev.stale_count[l] > 0;
          odd[l] = ev.odd_index[l] >= 0;
        end
        $display("cycle %0d: event %0d skips layers %08b, stale words on %08b, a bad tag on %08b, start gaps %p, end gaps %p",
                 cycle, tag, skipped, stale, odd, ev.start_gap, ev.end_gap);
      end
      // Without +all_shapes an event that may run with six layers has
      // layers 6 and 7 no longer than its other layers, and goes out once
      // their lanes are idle, so that it never ends with their words still
      // to come (six_leftover covers that case)
      shape_six = !eight && !all_shapes;
      if (shape_six)
        while (hit_queue[6].size() > 0 || hit_queue[7].size() > 0 || hit_valid[6] || hit_valid[7]) @(posedge clk);
      sb.first_in[tag] = -1;
      sb.first_out[tag] = -1;
      start = cycle + urange(0, 150);
      if (plan[i] == CUT) start = cycle;
      else if (forced_start >= 0) begin
        start = forced_start;
        forced_start = -1;
      end

      // Commit while this event arrives, by its tag or untagged
      if (kind >= 6 && kind <= 8) begin
        longint begun = cycle;
        int watch = 0;
        while (ev.skip[watch] || watch == ev.cut_layer) watch++;
        send_next(ev, start);
        shape_six = 0;
        while (tag_words[watch][tag] < ev.pause_index && cycle < begun + 20000) @(posedge clk);
        commit_now(arrive_mode0, any_mode1(), kind != 8, tag);
        if (commit_readback && chance(50)) read_commit_reg();
      end else send_next(ev, start);
      shape_six = 0;
      while (queued_words() > 300) @(posedge clk);
    end
    wait_drained(100);
    $display("random: %0d events, %0d commits, %0d events released by their generation, commit %0d in force at the end",
             events, sb.commits.size(), sb.resolved, sb.set_index);
    $display("random: %0d of %0d planned cuts made, %0d flushes with %0d m_mon words checked for framing only, %0d skipped layers, %0d events with foreign tags",
             sb.cuts_seen, sb.cuts_planned, flushes, sb.flush_unmatched, skips, foreign);
    $display("random: %0d cuts with a behind word ahead of the late words", cut_behind);
  endtask

  task automatic test_backpressure(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables(1);
    load_gap_percent = 50;
    track_ready_percent = 40;
    mon_ready_percent = 30;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 12, 0), mode1(16'h0, 256), 8000);
    random_events(40, 6, 15, 60);
    track_ready_percent = 10;
    mon_ready_percent = 70;
    random_events(10, 6, 0, 20);
  endtask

  // Odd combination counts: layer hit counts 1, 3 and 5 and odd caps, with
  // the track port stalling at random
  task automatic test_odd_combs(); /*verilator no_inline_task*/
    int caps[$] = '{7, 1, 9, 0, 3};
    max_cycles = 400000;
    random_tables();
    track_ready_percent = 50;
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 0, 1, 1, 7, 0), mode1(16'h0, 256), 8000);
    for (int round = 0; round < 5; round++) begin
      commit(mode0(7, 8'h0, 1, chance(50), 1, 1, caps[round], round == 2 ? 6 : 0), mode1(16'h0, 256), 1, next_tag);
      for (int i = 0; i < 8; i++) begin
        tak_event ev = new(next_tag);
        int roads = urange(1, 5);
        for (int r = 0; r < roads; r++) begin
          int address = urange(0, BANK_PATTERNS - 1);
          if (tables.pattern[address] == 0) continue;
          for (int l = 0; l < 8; l++) begin
            int n = (l == urange(0, 7)) ? (chance(50) ? 3 : 5) : 1;
            if (chance(10)) n = 3;
            if (l == 0 && chance(15)) continue;
            gen.plant(ev, address, 8'(1 << l), n, n, 0);
          end
        end
        for (int l = 0; l < 8; l++) repeat (urange(0, 4)) gen.add_noise(ev, l);
        ev.shuffle_hits();
        send_next(ev, cycle + urange(0, 40));
      end
    end
  endtask

  // Long m_track and m_mon stalls at event boundaries
  task automatic test_track_stall(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    boundary_stall_percent = 60;
    boundary_stall_min = 300;
    boundary_stall_max = 3000;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(30, 5, 10, 30);
  endtask

  // Flush while both output ports are stalled inside a frame
  function automatic string open_text(bit open);
    if (open) return "open";
    return "closed";
  endfunction

  task automatic test_flush_stalled(); /*verilator no_inline_task*/
    max_cycles = 400000;
    flush_exact = 1;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);

    // The model holds the first event until its end-event word shows that
    // it took the bring-up commit, so that word must leave before a flush
    // that the model predicts from the words it holds
    random_events(2, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 3; round++) begin
      int track_ends = sb.flushed_track_ends;
      int mon_ends = sb.flushed_mon_ends;
      bit track_close;
      bit mon_close;
      longint start = cycle;

      // Hold m_track after the second word of a frame, then m_mon wherever
      // it is, and let the pipeline settle behind them
      track_hold_after = 2 + round;
      while (!(track_hold && m_track_tvalid)) begin
        if (queued_words() < 20) send_next(gen.random_event(next_tag, 6, shadow1[15:0]));
        @(posedge clk);
        if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_track never stalled inside a frame");
      end
      start = cycle;
      while (!(mon_open_words > 0 && m_mon_tvalid) && cycle < start + 2000) @(posedge clk);
      mon_hold = 1;
      clocks(200);

      track_close = (track_open_words > 0 || m_track_tvalid) && !(m_track_tvalid && m_track_tlast);
      mon_close = (mon_open_words > 0 || m_mon_tvalid) && !(m_mon_tvalid && m_mon_tlast);
      $display("flush with the m_track frame %0s and the m_mon frame %0s", open_text(track_close),
               open_text(mon_close));
      fork
        flush_datapath();
        begin
          clocks(urange(20, 300));
          track_hold_after = 0;
          track_hold = 0;
          mon_hold = 0;
        end
      join
      if (sb.flushed_track_ends != track_ends + (track_close ? 1 : 0))
        sb.error($sformatf("m_track: %0d FLUSHED end-event words, expected %0d",
                           sb.flushed_track_ends - track_ends, track_close));
      if (sb.flushed_mon_ends != mon_ends + (mon_close ? 1 : 0))
        sb.error($sformatf("m_mon: %0d flushed end words, expected %0d", sb.flushed_mon_ends - mon_ends,
                           mon_close));
      random_events(6, 5, 0, 40);
      clear_status();
    end
  endtask

  task automatic test_flush_mid(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    track_ready_percent = 80;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 5), mode1(16'h0, 256), 8000);
    for (int f = 0; f < 4; f++) begin
      random_events(urange(3, 8), 5, 0, 40);
      clocks(urange(10, 400));
      $display("flush at cycle %0d, next tag %0d", cycle, next_tag);
      flush_datapath();
      wait_flush_done();
    end
    random_events(8, 5, 0, 40);
    clear_status();
    random_events(8, 5, 0, 40);
  endtask

  task automatic test_reset_mid(); /*verilator no_inline_task*/
    max_cycles = 600000;
    check_reset_ports = 1;
    random_tables();
    track_ready_percent = 80;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 5), mode1(16'h0, 256), 8000);
    for (int r = 0; r < 3; r++) begin
      int read_id;
      int write_id;
      random_events(urange(3, 8), 5, 0, 40);
      clocks(urange(10, 400));
      $display("port reset at cycle %0d, next tag %0d", cycle, next_tag);

      // An AXI read and write wait through the reset, the hit streams keep
      // presenting words
      reset_request = 12;
      while (reset_left == 0) @(posedge clk);
      read_id = axi_submit(0, `TAK_R_ID, 0);
      write_id = axi_submit(1, `TAK_R_TIMEOUT, 32'd6000);
      while (reset_left != 0) @(posedge clk);
      axi_wait(read_id);
      axi_wait(write_id);
      if (axi_result[read_id] != `TAK_ID_VALUE) sb.error($sformatf("ID read after reset gives %08x", axi_result[read_id]));
      $display("first AXI read accepted %0d cycles after reset", axi_accept_cycle[read_id] - reset_release_cycle);
      expect_reg(`TAK_R_TIMEOUT, 32'd6000, 32'hFFFF, "TIMEOUT written after reset");
      expect_reg(`TAK_R_ACT_MODE0, `TAK_M0_RESET, 32'hFFFF_FFFF, "ACT_MODE0 after reset");

      // Tables again, then run
      load_tables(BANK_PATTERNS);
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 5), mode1(16'h0, 256), 0, 0);
      set_run_quiet(1);
    end
    random_events(10, 5, 0, 40);
  endtask

  // Events without roads, with every road unfit, and with all but one road
  // dropped by rw. Patterns use modules 0..3, noise modules 4..5, module 6
  // is invalid and module 7 out of sector.
  task automatic test_noroad(); /*verilator no_inline_task*/
    int family = 100;
    max_cycles = 400000;
    tables.regular_modules(8);
    tables.modules_per_layer = 4;
    tables.random_bank(BANK_PATTERNS, 5, 0, 0);
    for (int l = 0; l < 8; l++) begin
      tables.module_entry[l * 256 + 6][`TAK_MT_VALID] = 1'b0;
      tables.module_entry[l * 256 + 7][`TAK_MT_IN_SECTOR] = 1'b0;
    end
    tables.pattern[family] = tables.random_pattern(0);
    for (int a = family + 1; a <= family + 3; a++) begin
      tables.pattern[a] = tables.pattern[family];
      tables.pattern[a][18 * (a - family) +: 16] = tables.random_ss(a - family);
    end
    tables.modules_per_layer = 8;
    tables.random_sectors(BANK_PATTERNS, 8);
    tables.random_csets(8, 11);
    track_ready_percent = 50;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 0, 1, 16, 0), mode1(16'h0, 256), 8000);

    for (int round = 0; round < 2; round++) begin
      if (round == 1) commit_idle(mode0(6, 8'h0, 1, 0, 1, 0, 16, 4), mode1(16'h0, 256));
      for (int kind = 0; kind < 6; kind++)
        for (int i = 0; i < 3; i++) begin
          tak_event ev = new(next_tag);
          case (kind)
            0: ;
            1: for (int l = 0; l < 8; l++) repeat (urange(1, 10)) ev.add(l, 8'(urange(4, 5)), 16'(urange(-16384, 16383)));
            2: for (int l = 0; l < 8; l++) repeat (urange(1, 10)) ev.add(l, 8'(urange(6, 7)), 16'(urange(-16384, 16383)));
            3: begin
              int address = urange(0, BANK_PATTERNS - 1);
              bit [7:0] mask = 8'hFF;
              mask[urange(0, 7)] = 1'b0;
              if (i == 1) mask[urange(0, 7)] = 1'b0;
              if (i == 2) begin
                mask = 8'hFF;
                mask[urange(0, 3)] = 1'b0;
                mask[urange(4, 7)] = 1'b0;
              end
              gen.plant(ev, address, mask, 1, 2, 0);
            end
            4: gen.plant(ev, family, 8'hFF, 1, 1, 0);
            default: begin
              gen.plant(ev, urange(0, BANK_PATTERNS - 1), 8'hFF, 1, 2, 0);
              gen.plant(ev, family, 8'hFF, 1, 1, 0);
            end
          endcase
          ev.shuffle_hits();
          send_next(ev, cycle + urange(0, 30));
        end
    end
  endtask

  // Mode change requested by tag while the event before it is half sent
  task automatic test_mode_tag(); /*verilator no_inline_task*/
    bit [31:0] value;
    max_cycles = 400000;
    random_tables();
    track_ready_percent = 80;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 20);
    for (int k = 0; k < 8; k++) begin
      bit [7:0] tag = next_tag;
      bit [31:0] m0 = random_mode0();
      bit [31:0] m1 = random_mode1();
      tak_event ev = gen.random_event(tag, 4, shadow1[15:0]);
      for (int l = 0; l < 8; l++) repeat (24) gen.add_noise(ev, l);
      ev.pause_index = 12;
      ev.pause_gap = 120;
      send_next(ev);
      while (!layers_reached(tag, 12)) @(posedge clk);
      commit(m0, m1, 1, tag + 8'd1);
      reg_read(`TAK_R_STATUS, value);
      if (!value[1] || value[23:16] != 8'(tak_model_reg_read(32'h00C) >> 16))
        sb.error($sformatf("STATUS %08x after a commit for tag %0d", value, tag + 8'd1));
      expect_reg(`TAK_R_PEND_MODE0, m0, 32'hFFFF_FFFF, "PEND_MODE0");
      expect_reg(`TAK_R_PEND_MODE1, m1, 32'hFFFF_FFFF, "PEND_MODE1");
      reg_write(`TAK_R_MODE0, random_mode0());
      reg_write(`TAK_R_MODE1, random_mode1());
      expect_reg(`TAK_R_PEND_MODE0, m0, 32'hFFFF_FFFF, "PEND_MODE0 after a shadow write");
      random_events(urange(1, 3), 4, 0, 20);
    end

    // A commit for the tag of the event being received stays pending; a
    // later one replaces it
    for (int k = 0; k < 2; k++) begin
      bit [7:0] tag;
      tak_event ev;
      wait_drained(50);
      tag = next_tag;
      ev = gen.random_event(tag, 4, shadow1[15:0]);
      for (int l = 0; l < 8; l++) repeat (24) gen.add_noise(ev, l);
      ev.pause_index = 12;
      ev.pause_gap = 120;
      send_next(ev);
      while (!layers_reached(tag, 12)) @(posedge clk);
      commit(random_mode0(), random_mode1(), 1, tag);
      random_events(4, 4, 0, 20);
    end
  endtask

  // From six to eight layers with events queued behind stalled outputs
  task automatic test_mode_6to8(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(5, 8'h0, 0, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 5, 0, 20);
    for (int round = 0; round < 2; round++) begin
      bit eight = (round == 0);
      wait_drained(50);
      track_hold = 1;
      mon_hold = 1;
      random_events(5, 6, 0, 0);
      commit(mode0(eight ? 7 : 5, 8'h0, eight, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, next_tag);
      random_events(6, 6, 0, 0);
      wait_sent();
      clocks(1500);
      track_hold = 0;
      mon_hold = 0;
      random_events(3, 5, 0, 20);
    end
  endtask

  // One layer ending late: under a long timeout nothing is cut, under a
  // short one the layer is cut and the testbench declares it to the model
  task automatic test_timeout_late(); /*verilator no_inline_task*/
    tak_event ev;
    bit [7:0] tag;
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 2000);
    random_events(3, 4, 0, 20);
    wait_drained(50);

    ev = gen.random_event(next_tag, 4, shadow1[15:0]);
    ev.end_gap[3] = 600;
    send_next(ev);
    wait_drained(50);
    ev = gen.random_event(next_tag, 4, shadow1[15:0]);
    ev.start_gap[6] = 700;
    send_next(ev);
    random_events(2, 4, 0, 20);
    wait_drained(50);

    reg_write(`TAK_R_TIMEOUT, 150);
    for (int k = 0; k < 3; k++) begin
      int late[$];
      tag = next_tag;
      ev = gen.random_event(tag, 4, shadow1[15:0]);
      case (k)
        0: late = '{5};
        1: late = '{0};
        default: late = '{1, 6};
      endcase
      foreach (late[i]) begin
        if (k == 1) ev.start_gap[late[i]] = 900;
        else ev.end_gap[late[i]] = 900;
      end
      send_next(ev);
      for (int l = 0; l < 8; l++) begin
        bit is_late = 0;
        foreach (late[i]) if (late[i] == l) is_late = 1;
        if (!is_late) while (!tag_ended[l][tag]) @(posedge clk);
      end
      foreach (late[i]) tak_model_timeout_layer(late[i]);
      wait_sent();
      random_events(2, 4, 0, 20);
      wait_drained(50);
    end
  endtask

  // One layer cut by the timeout in each round. Its late words arrive
  // before, with and after the next event's words on the other layers,
  // and another layer holds a word that is ahead, in the cut event or in
  // the next one. The model is told where each cut falls, so every count
  // and flag of the events around it is checked.
  task automatic test_timeout_cut(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 150);
    random_events(3, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 6; round++) begin
      int cut_layer = urange(0, 7);
      int held_layer = (cut_layer + urange(1, 7)) % 8;
      int offset[3] = '{300, 0, -40};
      longint resume = cycle + 800;
      longint next_start = resume + offset[round % 3];
      tak_event cut_event = gen.random_event(next_tag, 4, shadow1[15:0]);
      tak_event next_event = gen.random_event(next_tag + 8'd1, 4, shadow1[15:0]);
      tak_event after_event = gen.random_event(next_tag + 8'd2, 4, shadow1[15:0]);

      while (cut_event.hits[cut_layer].size() < 4) gen.add_noise(cut_event, cut_layer);
      cut_event.cut_layer = cut_layer;
      cut_event.cut_resume = resume;
      cut_event.cut_index = round < 3 ? urange(1, cut_event.hits[cut_layer].size() - 1) : 0;
      $display("round %0d: event %0d cut on layer %0d after %0d of %0d hits, late words at cycle %0d, next event at %0d, held word on layer %0d",
               round, cut_event.tag, cut_layer, cut_event.cut_index, cut_event.hits[cut_layer].size(), resume,
               next_start, held_layer);

      // The held layer skips the next event, so the event after it waits
      // at its head. Skipping the cut event instead would start the next
      // event on that word right after the cut, and the timeout would then
      // close the next event's other layers as well.
      next_event.skip[held_layer] = 1;
      send_next(cut_event);
      send_next(next_event, next_start);
      send_next(after_event, next_start);
      random_events(3, 4, 0, 20);
      wait_drained(50);
    end

    // Late words dropped while no event is current wait to be counted in
    // the next event started, and a flush before that event clears them
    begin
      tak_event cut_event = gen.random_event(next_tag, 4, shadow1[15:0]);
      while (cut_event.hits[3].size() < 3) gen.add_noise(cut_event, 3);
      cut_event.cut_layer = 3;
      cut_event.cut_index = 1;
      cut_event.cut_resume = cycle + 800;
      send_next(cut_event);
      wait_drained(50);
      flush_datapath();
      random_events(3, 4, 0, 20);
      wait_drained(50);
    end
  endtask

  // Six-layer events whose layer 6 and 7 words arrive after they have
  // ended, while no event is current or while the next event is current.
  // Those words are dropped up to their tlast without count or flag,
  // whether the next event has eight layers or six. In rounds 2 and 3 the
  // late words belong to the first of two six-layer events and arrive
  // after both have ended.
  task automatic send_late_layer(tak_event ev, int layer, longint not_before, bit bad_tag);
    bit first = 1;
    hit_item_t item;
    while (ev.hits[layer].size() < 12) gen.add_noise(ev, layer);
    for (int h = 0; h <= ev.hits[layer].size(); h++) begin
      item.tag = ev.tag;
      item.last = h == ev.hits[layer].size();
      item.data = item.last ? ev.end_word(layer) : ev.hits[layer][h];
      if (bad_tag && h == 3) item.tag = ev.tag + 8'd40;
      push_item(layer, item, 0, not_before, first);
    end
  endtask

  task automatic test_six_leftover(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(5, 8'h0, 0, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(2, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 6; round++) begin
      bit next_eight = round < 4;
      bit two = round == 2 || round == 3;
      int delay = round % 2 == 0 ? 400 : 60;
      tak_event six = gen.random_event(next_tag, 4, shadow1[15:0]);
      tak_event second = gen.random_event(next_tag + 8'd1, 4, shadow1[15:0]);
      tak_event next_event = gen.random_event(next_tag + (two ? 8'd2 : 8'd1), 4, shadow1[15:0]);
      int late[$] = round < 2 ? '{6} : '{6, 7};

      commit(mode0(next_eight ? 7 : 5, 8'h0, next_eight, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, next_event.tag);
      $display("round %0d: six-layer event %0d, layers %p late by 200 cycles%s, next event %0d with %0d layers after %0d cycles",
               round, six.tag, late, two ? $sformatf(", after six-layer event %0d", second.tag) : "", next_event.tag,
               next_eight ? 8 : 6, delay);
      foreach (late[i]) six.skip[late[i]] = 1;
      send_next(six);
      if (two) begin
        foreach (late[i]) second.skip[late[i]] = 1;
        send_next(second);
      end
      foreach (late[i]) send_late_layer(six, late[i], cycle + 200, round >= 4);
      if (two) foreach (late[i]) send_late_layer(second, late[i], 0, 0);
      send_next(next_event, cycle + delay);
      wait_sent();
      commit(mode0(5, 8'h0, 0, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, next_tag);
      random_events(2, 4, 0, 20);
      wait_drained(50);
    end
  endtask

  // A layer with 240 buffered hits under a short timeout: nothing is cut.
  // Two heavy events behind held output ports keep the third from starting
  // until all its words are buffered.
  task automatic test_timeout_busy(); /*verilator no_inline_task*/
    max_cycles = 400000;
    rate_tables(0);
    bring_up(PATTERNS, mode0(8, 8'h0, 1, 0, 1, 1, 16, 0), mode1(16'h0, 256), 100);
    for (int round = 0; round < 2; round++) begin
      int busy = round == 0 ? 4 : 7;
      tak_event ev;
      track_hold = 1;
      mon_hold = 1;
      send_next(rate_event(next_tag, 0, urange(0, 3)));
      send_next(rate_event(next_tag, 0, urange(0, 3)));
      wait_sent();
      ev = new(next_tag);
      for (int h = 0; h < 239; h++) ev.add(busy, 8'(urange(2, 7)), 16'(urange(-16384, 16383)));
      for (int l = 0; l < 8; l++) begin
        bit [7:0] module_id;
        bit [15:0] coord;
        void'(tables.find_hit(l, tables.pattern[0][18 * l +: 16], module_id, coord));
        ev.add(l, module_id, coord);
        if (l != busy) repeat (round == 0 ? 2 : 0) ev.add(l, 8'(urange(2, 7)), 16'(urange(-16384, 16383)));
      end
      ev.skip = '{default: 1'b1};
      ev.skip[busy] = 1'b0;
      clear_tag(ev.tag);
      send(ev);
      while (!tag_ended[busy][ev.tag]) @(posedge clk);
      ev.skip = '{default: 1'b0};
      ev.skip[busy] = 1'b1;
      send(ev);
      next_tag = ev.tag + 1;
      wait_sent();
      clocks(600);
      track_hold = 0;
      mon_hold = 0;
      wait_drained(50);
    end
  endtask

  task automatic test_hit_cap(); /*verilator no_inline_task*/
    int caps[$] = '{0, 1, 5, 17, 256, 300, 511, 3};
    max_cycles = 400000;
    random_tables();
    gen.parity_error_permille = 40;
    gen.noise_max = 40;
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    foreach (caps[c]) begin
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, caps[c]), 1, next_tag);
      random_events(3, 5, 0, 30);
    end
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1, next_tag);
    begin
      tak_event ev = gen.random_event(next_tag, 3, 16'h0);
      repeat (262) gen.add_noise(ev, 4);
      send_next(ev);
    end
    random_events(3, 5, 0, 30);
  endtask

  // Writes into address holes and malformed packets; nothing fires from a hole
  task automatic test_holes(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    int holes[$] = '{512, 513, 1000, 2047, 4095};
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 20);
    wait_drained(50);
    set_run(0);

    // Holes in every table, some packets straddling the end
    foreach (holes[i]) tables.pattern[holes[i]] = tables.random_pattern(0);
    tables.pattern[510] = tables.random_pattern(0);
    tables.pattern[511] = tables.random_pattern(0);
    tables.pack_patterns(beats, 510, 4);
    tables.pack_patterns(beats, 1000, 1);
    tables.pack_patterns(beats, 2047, 1);
    tables.pack_patterns(beats, 4095, 1);
    tables.header(beats, 1, 2046, 3);
    tables.data_beat(beats, {10'h0, tables.module_entry[2046]}, 0);
    tables.data_beat(beats, {10'h0, tables.module_entry[2047]}, 0);
    tables.data_beat(beats, 64'h003F_FFFF_FFFF_FFFF, 1);
    tables.header(beats, 1, 65535, 1);
    tables.data_beat(beats, 64'h003F_FFFF_FFFF_FFFF, 1);
    tables.header(beats, 2, 4095, 2);
    tables.data_beat(beats, {56'h0, tables.sector[4095]}, 0);
    tables.data_beat(beats, 64'h5, 1);
    tables.header(beats, 2, 40000, 1);
    tables.data_beat(beats, 64'h3, 1);
    tables.cset[255] = tables.make_cset(11, 10, 10, 17, 100);
    tables.header(beats, 3, 255, 2);
    for (int w = 0; w < 48; w++) tables.data_beat(beats, w < 24 ? tables.cset[255][64 * w +: 64] : 64'($urandom), w == 47);
    load(beats);
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_LOAD_HOLE, 32'h1 << `TAK_F_LOAD_HOLE, "STICKY after hole writes");

    // Malformed packets: unknown target, tlast inside the second entry,
    // no tlast on the last beat, then an empty packet
    beats.delete();
    tables.header(beats, 9, 0, 2);
    tables.data_beat(beats, 64'h1234, 0);
    tables.data_beat(beats, 64'h5678, 1);
    tables.pattern[40] = tables.random_pattern(0);
    tables.header(beats, 0, 40, 2);
    tables.data_beat(beats, tables.pattern[40][63:0], 0);
    tables.data_beat(beats, tables.pattern[40][127:64], 0);
    tables.data_beat(beats, {48'h0, tables.pattern[40][143:128]}, 0);
    tables.data_beat(beats, 64'hFFFF_FFFF_FFFF_FFFF, 1);
    tables.header(beats, 2, 7, 1);
    tables.data_beat(beats, {56'h0, tables.sector[7]}, 0);
    tables.data_beat(beats, 64'h1, 0);
    tables.data_beat(beats, 64'h2, 1);
    tables.header(beats, 1, 0, 0);
    load(beats);
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_LOAD_FORMAT, 32'h1 << `TAK_F_LOAD_FORMAT, "STICKY after malformed packets");
    set_run(1);

    for (int round = 0; round < 3; round++) begin
      foreach (holes[i]) begin
        tak_event ev = gen.random_event(next_tag, 2, 16'h0);
        gen.plant(ev, holes[i], 8'hFF, 1, 1, 0);
        if (i == 0) gen.plant(ev, 40, 8'hFF, 1, 1, 0);
        if (i == 1) gen.plant(ev, 511, 8'hFF, 1, 1, 0);
        send_next(ev);
      end
    end
  endtask

  // Full-scale coordinates and constants that saturate the fit
  task automatic test_saturate(); /*verilator no_inline_task*/
    bit [15:0] extremes[$] = '{16'd0, 16'd1, 16'd65534, 16'd16383, 16'd16382, 16'd32768};
    max_cycles = 400000;
    tables.modules_per_layer = 2;
    for (int l = 0; l < 8; l++) begin
      tables.module_entry[l * 256] = tables.make_module(-32768, 0, 0, 65535, 1, 1);
      tables.module_entry[l * 256 + 1] = tables.make_module(0, 1, 0, 16384, 1, 1);
      tables.module_loaded[l * 256] = 1;
      tables.module_loaded[l * 256 + 1] = 1;
    end
    for (int a = 0; a < 64; a++)
      for (int l = 0; l < 8; l++)
        tables.pattern[a][18 * l +: 16] = chance(70) ? extremes[urange(0, extremes.size() - 1)] : 16'($urandom);
    tables.random_sectors(64, 8);
    for (int s = 0; s < 8; s++)
      tables.cset[s] = (s < 5) ? tables.make_cset(17, urange(2, 8), 0, 8, 131071)
                               : tables.make_cset(12, 10, 12, 16, 1000);
    bring_up(64, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    for (int i = 0; i < 30; i++) begin
      tak_event ev = new(next_tag);
      repeat (urange(1, 4)) begin
        bit [7:0] mask = 8'hFF;
        if (chance(50)) mask[urange(0, 7)] = 1'b0;
        gen.plant(ev, urange(0, 63), mask, 1, 2, 0);
      end
      for (int l = 0; l < 8; l++) if (chance(30)) ev.add(l, 8'd1, 16'h7FFF);
      ev.shuffle_hits();
      send_next(ev, cycle + urange(0, 30));
    end
  endtask

  // Many hits on one superstrip: the per-layer and per-road hit limits
  task automatic test_repeated_ss(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 0, 0), mode1(16'h0, 256), 8000);
    for (int round = 0; round < 3; round++) begin
      if (round == 1) commit(mode0(6, 8'h0, 1, 1, 1, 1, 24, 5), mode1(16'h5555, 256), 1, next_tag);
      if (round == 2) commit(mode0(7, 8'h0, 1, 0, 1, 1, 40, 0), mode1(16'h0, 256), 1, next_tag);
      for (int i = 0; i < 8; i++) begin
        tak_event ev = new(next_tag);
        int address = urange(0, BANK_PATTERNS - 1);
        case (i % 4)
          0: begin
            gen.plant(ev, address, 8'hFF, 1, 1, 0);
            gen.plant(ev, address, 8'h04, 10, 10, 0);
          end
          1: gen.plant(ev, address, 8'hFF, 3, 3, 0);
          2: begin
            bit [7:0] module_id;
            bit [15:0] coord;
            gen.plant(ev, address, 8'hFF, 1, 2, 0);
            if (tables.find_hit(3, tables.layer_word(address, 3), module_id, coord))
              repeat (3) ev.add(3, module_id, coord);
          end
          default: begin
            gen.plant(ev, address, 8'hFF, 2, 4, 0);
            gen.plant(ev, urange(0, BANK_PATTERNS - 1), 8'hFF, 1, 3, 0);
          end
        endcase
        for (int l = 0; l < 8; l++) repeat (urange(0, 3)) gen.add_noise(ev, l);
        ev.shuffle_hits();
        send_next(ev, cycle + urange(0, 30));
      end
    end
  endtask

  // Foreign tags: one word far ahead (bad), layers ahead by 1 and by 4,
  // and a stale word behind
  task automatic test_tag_bad(); /*verilator no_inline_task*/
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    next_tag = 10;
    for (int i = 0; i < 30; i++) begin
      bit [7:0] tag = next_tag;
      tak_event ev = gen.random_event(tag, 4, 16'h0);
      while (ev.hits[3].size() < 4) gen.add_noise(ev, 3);
      if (tag == 10 || tag == 17) begin
        ev.odd_index[3] = 2;
        ev.odd_tag[3] = tag + 8'd64;
      end
      if (tag == 12) ev.skip[5] = 1;
      if (tag >= 20 && tag <= 23) ev.skip[4] = 1;
      if (tag == 14 || tag == 26) begin
        ev.stale_count[6] = 2;
        ev.stale_tag[6] = tag - 8'd5;
      end
      if (tag == 27) begin
        ev.stale_count[1] = 1;
        ev.stale_tag[1] = tag - 8'd128;
      end
      send_next(ev, cycle + urange(0, 40));
    end
  endtask

  // Run cleared while every layer is inside an event: the event completes,
  // later events are dropped, the datapath goes idle and a load is accepted
  task automatic test_run_clear_mid(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    tak_event ev;
    bit [7:0] tag;
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    for (int round = 0; round < 2; round++) begin
      random_events(4, 4, 0, 20);
      wait_drained(50);
      tag = next_tag;
      ev = gen.random_event(tag, 5, 16'h0);
      for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 64) gen.add_noise(ev, l);
      for (int l = 0; l < 8; l++) while (ev.hits[l].size() > 64) void'(ev.hits[l].pop_back());
      ev.pause_index = 30;
      ev.pause_gap = 200;
      send_next(ev);
      while (!layers_reached(tag, 30)) @(posedge clk);
      reg_write(`TAK_R_CTRL, 32'h0);

      // Second round: the sources go on sending while the run is clear
      if (round == 1) random_events(2, 4, 0, 20);
      wait_drained(50);
      wait_status_idle();

      for (int a = 0; a < 64; a++) tables.sector[a] = 8'(urange(0, tables.sectors_used - 1));
      beats.delete();
      tables.pack_sectors(beats, 0, 64);
      load(beats);
      set_run_quiet(1);
    end
    random_events(6, 4, 0, 20);
  endtask

  // Rate: 400 kHz Poisson events, 64 hits per layer, 128 roads of 4
  // combinations, hit-sharing threshold 6 of 8 layers

  task automatic test_rate(bit two_layers); /*verilator no_inline_task*/
    int events = 300;
    longint start;
    longint sorted[$];
    longint p99;
    int index;
    void'($value$plusargs("events=%d", events));
    max_cycles = 200000 + 1200 * events;
    rate_tables(two_layers);
    bring_up(PATTERNS, mode0(8, 8'h0, 1, 0, 1, 1, 16, 6), mode1(16'h0, 256), 1024);
    if (two_layers) $display("rate: %0d events, two extra hits on layers 2 and 5, hit-sharing threshold 6", events);
    else $display("rate: %0d events, three extra hits on layer 2, hit-sharing threshold 6", events);
    start = cycle + 50;
    count_backpressure = 1;
    for (int i = 0; i < events; i++) begin
      real u = real'($urandom) / 4294967296.0;
      tak_event ev = rate_event(next_tag, two_layers, urange(0, 3));
      send_next(ev, start);
      start += longint'(-900.0 * $ln(1.0 - u));
      while (queued_words() > 1000) @(posedge clk);
    end
    wait_drained(200);
    count_backpressure = 0;

    sorted = latencies;
    sorted.sort();
    index = (99 * sorted.size() + 99) / 100 - 1;
    p99 = sorted.size() > 0 ? sorted[index] : 0;
    $display("rate: %0d events, 99th-percentile latency %0d cycles (%0.2f us), max %0d cycles",
             sorted.size(), p99, real'(p99) / 360.0, sorted.size() > 0 ? sorted[sorted.size() - 1] : 0);
    $display("rate: s_hit backpressure in %0d lane-cycles", hit_backpressure);
    if (sorted.size() != events) sb.error($sformatf("rate: %0d latencies for %0d events", sorted.size(), events));
    if (tak_model_reg_read(32'h110) != 128 * events || tak_model_reg_read(32'h11C) != 512 * events)
      sb.error($sformatf("rate: the bank gives %0d roads and %0d combinations over %0d events",
                         tak_model_reg_read(32'h110), tak_model_reg_read(32'h11C), events));
    if (p99 >= 2160) sb.error($sformatf("rate: 99th-percentile latency %0d cycles, limit 2160", p99));
    if (hit_backpressure != 0) sb.error("rate: s_hit tready went low with a word waiting");
  endtask

  // Register traffic in the background: reads of status and counters,
  // writes of the interrupt and freeze masks. Freeze mask bits 13 and up
  // have no effect, so the spy keeps recording.
  bit reg_traffic = 0;

  task automatic register_traffic();
    while (reg_traffic) begin
      if (axi_queue.size() < 2) begin
        if (chance(50)) void'(axi_submit(0, chance(50) ? `TAK_R_STATUS : 12'(`TAK_R_COUNTER0 + 4 * urange(0, 22)), 0));
        else if (chance(50)) void'(axi_submit(1, `TAK_R_IRQ_MASK, $urandom));
        else void'(axi_submit(1, `TAK_R_FREEZE_MASK, $urandom & 32'hFFFF_E000));
      end
      clocks(urange(0, 6));
    end
  endtask

  task automatic wait_axi_idle();
    while (axi_queue.size() > 0 || axi_state != AXI_IDLE) @(posedge clk);
  endtask

  // Every register after a reset, as the model has it from the reset and
  // the writes since
  task automatic check_registers(string when);
    check_reg(`TAK_R_CTRL, 32'h7, {"CTRL ", when});
    check_reg(`TAK_R_STATUS, 32'hFFFF_FF02, {"STATUS ", when});
    check_reg(`TAK_R_STICKY, 32'hFFFF_FFFF, {"STICKY ", when});
    check_reg(`TAK_R_IRQ_MASK, 32'hFFFF_FFFF, {"IRQ_MASK ", when});
    check_reg(`TAK_R_FREEZE_MASK, 32'hFFFF_FFFF, {"FREEZE_MASK ", when});
    check_reg(`TAK_R_TIMEOUT, 32'hFFFF_FFFF, {"TIMEOUT ", when});
    check_reg(`TAK_R_MODE0, 32'hFFFF_FFFF, {"MODE0 ", when});
    check_reg(`TAK_R_MODE1, 32'hFFFF_FFFF, {"MODE1 ", when});
    check_reg(`TAK_R_COMMIT, 32'h3FF, {"COMMIT ", when});
    check_reg(`TAK_R_PEND_MODE0, 32'hFFFF_FFFF, {"PEND_MODE0 ", when});
    check_reg(`TAK_R_PEND_MODE1, 32'hFFFF_FFFF, {"PEND_MODE1 ", when});
    check_reg(`TAK_R_ACT_MODE0, 32'hFFFF_FFFF, {"ACT_MODE0 ", when});
    check_reg(`TAK_R_ACT_MODE1, 32'hFFFF_FFFF, {"ACT_MODE1 ", when});
    for (int k = 0; k < COUNTERS; k++)
      check_reg(12'(`TAK_R_COUNTER0 + 4 * k), 32'hFFFF_FFFF, $sformatf("COUNTER%0d %s", k, when));
  endtask

  // Lanes left inside an event by a reset end it with a lone end-event
  // word while run is clear, so that every layer is at an event boundary
  task automatic close_lanes();
    foreach (hit_queue[l]) hit_queue[l].delete();
    while (hit_valid.or() != 0) @(posedge clk);
    for (int l = 0; l < 8; l++)
      if (lane_in_event[l]) begin
        hit_item_t item;
        item.data = with_parity(32'h0);
        item.tag = hit_tag[l];
        item.last = 1;
        item.gap = 0;
        item.not_before = 0;
        hit_queue[l].push_back(item);
      end
    wait_sent();
    clocks(4);
  endtask

  // After a reset: tables without patterns first, which must fire nothing,
  // then the patterns, then traffic
  task automatic recover_after_reset(bit [31:0] m0, bit [31:0] m1);
    load_beat_t beats[$];
    for (int l = 0; l < LAYERS; l++) tables.pack_modules(beats, l * 256, tables.modules_per_layer);
    for (int a = 0; a < PATTERNS; a += 256) tables.pack_sectors(beats, a, 256);
    tables.pack_csets(beats, 0, tables.sectors_used);
    load(beats);
    commit(m0, m1, 0, 0);
    set_run_quiet(1);
    for (int i = 0; i < 3; i++) begin
      tak_event ev = gen.random_event(next_tag, 4, m1[15:0]);
      send_next(ev);
    end
    wait_drained(50);
    if (road_log.size() != 0) sb.error($sformatf("%0d roads fired after a reset before any pattern was loaded", road_log.size()));
    set_run_quiet(0);
    beats.delete();
    tables.pack_all(beats, PATTERNS);
    load(beats);
    set_run_quiet(1);
  endtask

  // Port reset alone in mid-traffic: hits, a load, register accesses and
  // both outputs stalling, all active when rst_n falls
  task automatic test_reset_traffic(); /*verilator no_inline_task*/
    bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 5);
    bit [31:0] m1 = mode1(16'h0, 256);
    max_cycles = 300000 + 60 * PATTERNS * 3;
    check_reset_ports = 1;
    random_tables();
    track_ready_percent = 50;
    mon_ready_percent = 50;
    bring_up(PATTERNS, m0, m1, 8000);
    random_events(4, 5, 0, 20);
    for (int round = 0; round < 4; round++) begin
      load_beat_t beats[$];
      bit loading = round % 2 == 1;
      int length = round == 0 ? 1 : urange(2, 20);

      // Either events with a load waiting behind run, or a load with run
      // clear while the sources go on sending
      if (loading) begin
        wait_drained(50);
        set_run_quiet(0);
        for (int a = 0; a < PATTERNS; a += 64) tables.pack_patterns(beats, a, 64);
      end else begin
        tables.pack_sectors(beats, 0, 64);
      end
      foreach (beats[i]) load_queue.push_back(beats[i]);
      reg_traffic = 1;
      fork
        register_traffic();
      join_none
      repeat (urange(8, 14)) begin
        tak_event ev = gen.random_event(next_tag, 5, 16'h0);
        ev.word_gap_percent = 20;
        ev.word_gap_max = 6;
        send_next(ev, cycle + urange(0, 40));
      end
      begin
        int left = urange(20, 300);
        while (queued_words() > left) @(posedge clk);
      end
      $display("port reset for %0d cycles at cycle %0d, %0d hit words and %0d load beats queued, AXI state %0d",
               length, cycle, queued_words(), load_queue.size(), axi_state);
      port_reset(length);
      reg_traffic = 0;
      load_queue.delete();
      road_log.delete();

      // Close an open packet and every open lane, then check every register
      while (load_valid) @(posedge clk);
      beats.delete();
      tables.data_beat(beats, 64'h9, 1);
      load(beats);
      close_lanes();
      wait_axi_idle();
      check_registers("after the reset");
      recover_after_reset(m0, m1);
      random_events(urange(4, 8), 5, 0, 30);
    end
  endtask

  // A transfer on every port at the first clock edge with rst_n high, and on s_load once the copy
  // walk has ended
  task automatic test_reset_first(); /*verilator no_inline_task*/
    bit [11:0] registers[2] = '{`TAK_R_TIMEOUT, `TAK_R_MODE0};
    bit [31:0] values[2] = '{32'd3000, 32'h0012_3007};
    bit [31:0] reset_values[2] = '{`TAK_TIMEOUT_RESET, `TAK_M0_RESET};
    bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    max_cycles = 300000 + 60 * PATTERNS * 3;
    check_reset_ports = 1;
    random_tables();
    bring_up(PATTERNS, m0, m1, 8000);
    random_events(4, 5, 0, 20);
    for (int round = 0; round < 2; round++) begin
      load_beat_t beats[$];
      int id;
      bit [31:0] value;
      tak_event ev;
      longint release_cycle;
      wait_drained(50);
      track_ready_percent = 100;
      mon_ready_percent = 100;

      // Requests presented while rst_n is low
      reset_request = urange(3, 12);
      while (reset_left == 0) @(posedge clk);
      clocks(1);
      lane_first_accept = '{default: -1};
      load_first_accept = -1;
      road_log.delete();
      id = axi_submit_pair(registers[round], values[round], registers[round]);
      tables.pack_all(beats, PATTERNS);
      foreach (beats[i]) load_queue.push_back(beats[i]);
      ev = gen.random_event(next_tag, 4, 16'h0);
      for (int l = 0; l < 8; l++) if (ev.hits[l].size() == 0) gen.add_noise(ev, l);
      send_next(ev);
      while (reset_left != 0) @(posedge clk);
      @(posedge clk);
      release_cycle = reset_release_cycle;

      // Accepted at the first edge with rst_n high
      axi_wait(id);
      for (int l = 0; l < 8; l++)
        if (lane_first_accept[l] != release_cycle)
          sb.error($sformatf("s_hit lane %0d: first word after the reset taken at cycle %0d, reset ended at %0d", l,
                             lane_first_accept[l], release_cycle));
      $display("reset ended at cycle %0d: write taken %0d cycles later, read %0d cycles later, reads %08x",
               release_cycle, axi_accept_cycle[id] - release_cycle, axi_read_accept_cycle[id] - release_cycle, axi_result[id]);
      if (axi_read_accept_cycle[id] <= axi_accept_cycle[id] && axi_result[id] != reset_values[round])
        sb.error($sformatf("register %03x read with or before its first write after the reset gives %08x, expected %08x",
                           registers[round], axi_result[id], reset_values[round]));
      if (axi_read_accept_cycle[id] > axi_accept_cycle[id] && axi_result[id] != values[round])
        sb.error($sformatf("register %03x read after its first write after the reset gives %08x, expected %08x",
                           registers[round], axi_result[id], values[round]));
      expect_reg(registers[round], values[round], 32'hFFFF_FFFF, "register written in the first cycle after the reset");
      check_walk(release_cycle, "reset_first");
      check_load_after_walk(release_cycle, "reset_first");

      // The event whose first words were taken at the first edge is dropped
      // at the port with run clear, then the next events run
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      wait_sent();
      clocks(4);
      check_registers("after the first transfers");
      commit(m0, m1, 0, 0);
      set_run_quiet(1);
      track_ready_percent = 70;
      mon_ready_percent = 70;
      random_events(6, 5, 0, 20);
    end
  endtask

  // ------------------------------------------------------------------
  // Readout order over every bank. Patterns sit at the edges of the
  // banks and of their 32-pattern groups, plus random addresses, and each
  // event fires a random subset while the one before is still read out
  // under stalls on both outputs.
  // ------------------------------------------------------------------
  int edge_address[$];

  function automatic void readout_tables();
    tables.regular_modules(8);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int base = b * 512;
      int group = urange(1, BANK_PATTERNS / 32 - 2);
      int more[$] = '{0, 1, 31, 32, 32 * group - 1, 32 * group, 32 * group + 31, BANK_PATTERNS - 32,
                      BANK_PATTERNS - 2, BANK_PATTERNS - 1};
      foreach (more[i]) edge_address.push_back(base + more[i]);
      repeat (12) edge_address.push_back(base + urange(0, BANK_PATTERNS - 1));
    end
    edge_address.sort();
    foreach (edge_address[i]) begin
      int address = edge_address[i];
      for (int l = 0; l < 8; l++) tables.pattern[address][18 * l +: 16] = 16'(3 * address + l % 2);
    end
    tables.mark_used(PATTERNS, 0);
    tables.random_sectors(PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  task automatic test_readout_order(); /*verilator no_inline_task*/
    int events = 40;
    void'($value$plusargs("events=%d", events));
    max_cycles = 200000 + 6000 * events;
    readout_tables();
    track_ready_percent = 40;
    mon_ready_percent = 50;
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 4, 0), mode1(16'h0, 256), 8000);
    for (int i = 0; i < events; i++) begin
      tak_event ev = new(next_tag);
      int count = chance(20) ? edge_address.size() : urange(1, 40);
      int chosen[$];
      for (int r = 0; r < count; r++) chosen.push_back(edge_address[urange(0, edge_address.size() - 1)]);
      if (i % 8 == 0) chosen = '{0, PATTERNS - 1};
      if (NUM_BANKS > 1 && i % 8 == 1) chosen = '{511, 512, 4095, 0};
      foreach (chosen[r]) begin
        bit [7:0] mask = 8'hFF;
        if (chance(25)) mask[urange(0, 7)] = 1'b0;
        gen.plant(ev, chosen[r], mask, 1, chance(10) ? 2 : 1, 0);
      end
      for (int l = 0; l < 8; l++) repeat (urange(0, 3)) gen.add_noise(ev, l);
      ev.shuffle_hits();
      send_next(ev);
      while (queued_words() > 400) @(posedge clk);
    end
    wait_drained(100);
    $display("readout: %0d roads over %0d events, %0d edge patterns in %0d banks", road_log.size(), events,
             edge_address.size(), NUM_BANKS);
    if (road_log.size() < 5 * events) sb.error($sformatf("readout: only %0d roads over %0d events", road_log.size(), events));
  endtask

  task automatic run_test(string name);
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "backpressure": test_backpressure();
      "odd_combs": test_odd_combs();
      "track_stall": test_track_stall();
      "flush_stalled": test_flush_stalled();
      "reset_mid": test_reset_mid();
      "flush_mid": test_flush_mid();
      "noroad": test_noroad();
      "mode_tag": test_mode_tag();
      "mode_6to8": test_mode_6to8();
      "timeout_late": test_timeout_late();
      "timeout_busy": test_timeout_busy();
      "timeout_cut": test_timeout_cut();
      "six_leftover": test_six_leftover();
      "hit_cap": test_hit_cap();
      "holes": test_holes();
      "saturate": test_saturate();
      "repeated_ss": test_repeated_ss();
      "tag_bad": test_tag_bad();
      "run_clear_mid": test_run_clear_mid();
      "reset_traffic": test_reset_traffic();
      "reset_first": test_reset_first();
      "readout_order": test_readout_order();
      "rate_one_layer": test_rate(0);
      "rate_two_layers": test_rate(1);
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
