// Diagnosis tests of tb_tak_top: check-pattern, spy buffers and byte strobes

  import "DPI-C" function int tak_model_check(input bit [143:0] words, input int mask);
  import "DPI-C" function int tak_model_check_address(input int index);

  localparam int SPY_TAPS = 10;
  localparam int SPY_DEPTH = 256;
  localparam int SPY_KEPT_EVENTS = 16;
  localparam bit [11:0] UNMAPPED = 12'h0FC;

  typedef bit [287:0] spy_entry_t;

  // ------------------------------------------------------------------
  // Port record since the last port reset
  // ------------------------------------------------------------------
  spy_entry_t record_entry[SPY_TAPS][$];
  longint     record_cycle[SPY_TAPS][$];
  int         record_base[SPY_TAPS];
  bit [31:0]  freeze_mask = 0;
  bit         freeze_seen = 0;
  bit [7:0]   freeze_tag;
  longint     freeze_cycle;
  int         freeze_index;
  int         outside_mask_events = 0;

  function automatic void record_clear();
    for (int tap = 0; tap < SPY_TAPS; tap++) begin
      record_entry[tap].delete();
      record_cycle[tap].delete();
      record_base[tap] = 0;
    end
    freeze_mask = 0;
    freeze_seen = 0;
    outside_mask_events = 0;
  endfunction

  // Static block, so no declaration carries an initial value
  always @(posedge clk) begin
    spy_entry_t entry;
    bit [12:0]  flags;
    if (!rst_n) record_clear();
    else begin
      for (int l = 0; l < 8; l++)
        if (hit_valid[l] && s_hit_tready[l]) begin
          entry = 0;
          entry[31:0] = hit_data[l];
          entry[40:32] = {hit_last[l], hit_tag[l]};
          record_entry[l].push_back(entry);
          record_cycle[l].push_back(cycle);
        end
      if (m_mon_tvalid && mon_ready) begin
        entry = 0;
        entry[31:0] = m_mon_tdata;
        entry[40] = m_mon_tlast;
        record_entry[8].push_back(entry);
        record_cycle[8].push_back(cycle);
      end
      if (m_track_tvalid && track_ready) begin
        entry = 0;
        entry[255:0] = m_track_tdata;
        entry[264] = m_track_tlast;
        record_entry[9].push_back(entry);
        record_cycle[9].push_back(cycle);
        flags = m_track_tdata[16 +: 13];
        if (m_track_tlast && m_track_tdata[255] && !freeze_seen) begin
          if ((flags & freeze_mask[12:0]) != 0) begin
            freeze_seen = 1;
            freeze_tag = m_track_tdata[7:0];
            freeze_cycle = cycle;
            freeze_index = record_entry[9].size() - 1;
            $display("cycle %0d: end-event word of tag %0d with flags %04x freezes the spy", cycle,
                     freeze_tag, flags);
          end else if (flags != 0) outside_mask_events++;
        end
      end
    end
  end

  function automatic bit entry_last(int tap, spy_entry_t entry);
    if (tap < 8) return entry[40];
    if (tap == 8) return entry[40];
    return entry[264];
  endfunction

  // Tag that names an event beginning at this entry
  function automatic bit [7:0] entry_tag(int tap, spy_entry_t entry);
    if (tap < 8) return entry[39:32];
    if (tap == 8) return entry[31:30] == 2'd2 ? entry[7:0] : entry[20:13];
    return entry[255] ? entry[7:0] : entry[`TAK_TK_TAG];
  endfunction

  function automatic int entry_words(int tap);
    return tap == 9 ? 9 : 2;
  endfunction

  function automatic string entry_text(int tap, spy_entry_t entry);
    if (tap < 8) return $sformatf("%08x tag %0d last %0d", entry[31:0], entry[39:32], entry[40]);
    if (tap == 8) return $sformatf("%08x last %0d", entry[31:0], entry[40]);
    return $sformatf("%064x last %0d", entry[255:0], entry[264]);
  endfunction

  // ------------------------------------------------------------------
  // Register helpers
  // ------------------------------------------------------------------
  bit [3:0]  bus_strobe;
  bit [11:0] bus_address;
  bit [31:0] bus_data;

  function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // The master always strobes every byte, so a partial write forces the
  // bus while it runs. The master hands the model the address and value
  // given here instead, which is the effect the write must have (UNMAPPED
  // when it must have none).
  task automatic partial_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe,
                               bit [11:0] model_address, bit [31:0] model_data);
    while (axi_queue.size() > 0 || axi_state != AXI_IDLE) @(posedge clk);
    bus_strobe = strobe;
    bus_address = address;
    bus_data = data;
    force s_axil_wstrb = bus_strobe;
    force s_axil_awaddr = bus_address;
    force s_axil_wdata = bus_data;
    reg_write(model_address, model_data);
    release s_axil_wstrb;
    release s_axil_awaddr;
    release s_axil_wdata;
  endtask

  task automatic read_counters(output bit [31:0] values[COUNTERS]);
    int ids[COUNTERS];
    for (int k = 0; k < COUNTERS; k++) ids[k] = axi_submit(0, 12'(`TAK_R_COUNTER0 + 4 * k), 0);
    for (int k = 0; k < COUNTERS; k++) begin
      axi_wait(ids[k]);
      values[k] = axi_result[ids[k]];
    end
  endtask

  task automatic wait_spy_frozen(int limit = 20000);
    bit [31:0] status;
    longint start = cycle;
    do begin
      reg_read(`TAK_R_STATUS, status);
      if (cycle > start + limit) begin
        sb.error($sformatf("spy not frozen %0d cycles after the wait began (testbench saw %0s)",
                           limit, freeze_seen ? "a flagged event" : "no flagged event"));
        return;
      end
    end while (!status[5]);
  endtask

  task automatic set_freeze_mask(bit [31:0] mask);
    reg_write(`TAK_R_FREEZE_MASK, mask);
    freeze_mask = mask;
  endtask

  // ------------------------------------------------------------------
  // Check-pattern
  // ------------------------------------------------------------------
  bit [17:0] check_word[8];
  int        check_total = 0;

  task automatic write_check_words(bit [17:0] words[8]);
    int ids[8];
    for (int k = 0; k < 8; k++) ids[k] = axi_submit(1, 12'(`TAK_R_CHECK_WORD0 + 4 * k), {14'h0, words[k]});
    axi_wait(ids[7]);
    check_word = words;
  endtask

  function automatic bit [143:0] packed_check_words();
    bit [143:0] words;
    for (int k = 0; k < 8; k++) words[18 * k +: 18] = check_word[k];
    return words;
  endfunction

  task automatic wait_check_idle(output bit [31:0] status, input int limit = 40000);
    longint start = cycle;
    do begin
      reg_read(`TAK_R_CHECK_STATUS, status);
      if (cycle > start + limit) begin
        sb.error($sformatf("check still busy after %0d cycles, CHECK_STATUS %08x", limit, status));
        return;
      end
    end while (status[16]);
  endtask

  // Read results and compare with the model list from position first on
  task automatic read_check_results(int expected_count, int first, int stored, string name);
    int ids[$];
    int wrong = 0;
    for (int i = first; i <= stored; i++) ids.push_back(axi_submit(0, `TAK_R_CHECK_RESULT, 0));
    foreach (ids[j]) begin
      int i = first + j;
      bit [31:0] value;
      bit [31:0] expected;
      axi_wait(ids[j]);
      value = axi_result[ids[j]];
      expected = (i < stored) ? (32'h8000_0000 | 32'(tak_model_check_address(i))) : 32'h0;
      if (value != expected) begin
        if (wrong < 4)
          sb.error($sformatf("%s: CHECK_RESULT read %0d gives %08x, expected %08x (%0d fired)", name,
                             i, value, expected, expected_count));
        wrong++;
      end
    end
    if (wrong > 4) sb.error($sformatf("%s: %0d wrong CHECK_RESULT reads in all", name, wrong));
  endtask

  // One check with the current words, compared in full with the model
  task automatic check_run(bit [7:0] mask, string name, output int fired);
    bit [31:0] status;
    int stored;
    fired = tak_model_check(packed_check_words(), int'(mask));
    stored = fired < 256 ? fired : 256;
    reg_write(`TAK_R_CHECK_CTRL, {23'h0, 1'b1, mask});
    wait_check_idle(status);
    if (status[18:16] != 3'b010 || int'(status[12:0]) != fired)
      sb.error($sformatf("%s: CHECK_STATUS %08x, expected done with %0d fired", name, status, fired));
    read_check_results(fired, 0, stored, name);
    check_total++;
  endtask

  task automatic check_words_of(int address, output bit [17:0] words[8]);
    for (int l = 0; l < 8; l++) begin
      words[l] = tables.pattern[address][18 * l +: 18];
      words[l][17:16] = 2'($urandom_range(3));
    end
  endtask

  // Bank for the check tests. Layer 0 takes one of a few group superstrips,
  // so a check on layer 0 alone covers a whole group and the groups cover
  // every address with few checks. Groups stay under 256 patterns to
  // avoid an overflow. Some patterns are copies that differ only in their
  // don't-care bits, a few are all zero or carry don't-care bits alone.
  bit [15:0] check_groups[$];

  function automatic void check_bank(int count, int groups);
    check_groups.delete();
    for (int g = 0; g < groups; g++) begin
      bit [15:0] ss;
      bit taken;
      do begin
        ss = tables.random_ss(0);
        taken = (ss == 0);
        foreach (check_groups[i]) if (check_groups[i] == ss) taken = 1;
      end while (taken);
      check_groups.push_back(ss);
    end
    check_groups.push_back(16'h0);
    for (int a = 0; a < count; a++) begin
      if (chance(4)) tables.pattern[a] = 0;
      else if (a > 0 && chance(8)) begin
        tables.pattern[a] = tables.pattern[urange(0, a - 1)];
        for (int l = 0; l < 8; l++) tables.pattern[a][18 * l + 16 +: 2] = 2'($urandom_range(3));
      end else begin
        tables.pattern[a] = tables.random_pattern(40);
        tables.pattern[a][15:0] = check_groups[a % groups];
      end
    end
    for (int i = 0; i < 3; i++) begin
      int a = urange(0, count - 1);
      tables.pattern[a] = 0;
      tables.pattern[a][18 * urange(0, 7) + 16 +: 2] = 2'(urange(1, 3));
    end
  endfunction

  // Patterns in the address holes, loaded after the bank so that a store
  // that wraps onto a real address would overwrite it
  bit [143:0] hole_pattern[$];

  task automatic load_hole_patterns();
    load_beat_t beats[$];
    int holes[$];
    if (NUM_BANKS * BANK_PATTERNS < 4096)
      holes = '{NUM_BANKS * BANK_PATTERNS, NUM_BANKS * BANK_PATTERNS + 5, 1536 + 7, 4095};
    holes.push_back(4096);
    holes.push_back(4096 + 3);
    holes.push_back(8192 + 200);
    holes.push_back(65535);
    hole_pattern.delete();
    foreach (holes[i]) begin
      bit [143:0] pattern = tables.random_pattern(30);
      hole_pattern.push_back(pattern);
      tables.header(beats, 0, holes[i], 1);
      tables.data_beat(beats, pattern[63:0], 0);
      tables.data_beat(beats, pattern[127:64], 0);
      tables.data_beat(beats, {48'h0, pattern[143:128]}, 1);
    end
    load(beats);
  endtask

  // Checks over a loaded bank: every group, a sample of single addresses
  // under the full mask and under six-layer masks, the hole patterns,
  // all-zero words and an empty mask
  task automatic check_bank_sweep(int samples);
    int patterns = NUM_BANKS * BANK_PATTERNS;
    int covered[int];
    int enabled = 0;
    int fired;
    bit [17:0] words[8];

    foreach (check_groups[g]) begin
      foreach (words[l]) words[l] = 18'($urandom);
      words[0] = {2'($urandom_range(3)), check_groups[g]};
      write_check_words(words);
      check_run(8'h01, $sformatf("group %04x", check_groups[g]), fired);
      for (int i = 0; i < fired && i < 4096; i++) covered[tak_model_check_address(i)] = 1;
    end
    for (int a = 0; a < patterns; a++) if (tables.pattern[a] != 0) enabled++;
    if (covered.num() != enabled)
      sb.error($sformatf("group checks cover %0d addresses of %0d enabled patterns", covered.num(), enabled));
    $display("check: %0d group checks cover %0d enabled patterns", check_groups.size(), covered.num());

    for (int s = 0; s < samples; s++) begin
      int address = urange(0, patterns - 1);
      bit [7:0] mask = 8'hFF;
      if (s % 2 == 1) begin
        int first = urange(0, 7);
        int second = (first + urange(1, 7)) % 8;
        mask[first] = 1'b0;
        mask[second] = 1'b0;
      end
      check_words_of(address, words);
      write_check_words(words);
      check_run(mask, $sformatf("address %0d mask %02x", address, mask), fired);
      if (tables.pattern[address] != 0 && fired == 0)
        sb.error($sformatf("model finds nothing for loaded address %0d", address));
    end

    foreach (hole_pattern[i]) begin
      for (int l = 0; l < 8; l++) words[l] = hole_pattern[i][18 * l +: 18];
      write_check_words(words);
      check_run(8'hFF, $sformatf("hole pattern %0d", i), fired);
    end

    words = '{default: 18'h0};
    write_check_words(words);
    check_run(8'hFF, "all-zero words", fired);
    check_words_of(urange(0, patterns - 1), words);
    write_check_words(words);
    check_run(8'h00, "empty mask", fired);
    if (fired != 0) sb.error("model fires patterns under an empty mask");
  endtask

  function automatic void check_tables();
    tables.random_modules(16, 4000);
    check_bank(NUM_BANKS * BANK_PATTERNS, NUM_BANKS > 1 ? 20 : 4);
    tables.random_sectors(NUM_BANKS * BANK_PATTERNS, 8);
    tables.random_csets(8, 11);
  endfunction

  task automatic stop_for_check();
    wait_drained(50);
    set_run_quiet(0);
    wait_status_idle();
  endtask

  task automatic test_diag_check();
    bit [31:0] counts_before[COUNTERS];
    bit [31:0] counts_after[COUNTERS];
    bit [31:0] status_before;
    bit [31:0] status_after;
    int track_words;
    int mon_words;
    max_cycles = 4000000;
    check_tables();
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h5555, 256), 8000);
    set_run(0);
    load_hole_patterns();
    set_run(1);
    random_events(NUM_BANKS > 1 ? 4 : 10, 5, 0, 40);

    // Checks between events, with the ports and counters watched
    stop_for_check();
    read_counters(counts_before);
    reg_read(`TAK_R_STATUS, status_before);
    track_words = record_entry[9].size();
    mon_words = record_entry[8].size();
    check_bank_sweep(NUM_BANKS > 1 ? 24 : 48);
    if (record_entry[9].size() != track_words || record_entry[8].size() != mon_words)
      sb.error($sformatf("%0d m_track and %0d m_mon words left during the checks",
                         record_entry[9].size() - track_words, record_entry[8].size() - mon_words));
    read_counters(counts_after);
    for (int k = 0; k < COUNTERS; k++)
      if (counts_after[k] != counts_before[k]) sb.error($sformatf("COUNTER%0d moved from %0d to %0d during the checks", k, counts_before[k], counts_after[k]));
    reg_read(`TAK_R_STATUS, status_after);
    if (status_after != status_before)
      sb.error($sformatf("STATUS %08x after the checks, %08x before", status_after, status_before));
    $display("check: %0d checks", check_total);

    set_run_quiet(1);
    random_events(NUM_BANKS > 1 ? 4 : 10, 5, 0, 40);
  endtask

  // More than 256 fired patterns: the first 256 are kept, all are counted
  task automatic test_diag_check_ovf();
    int fired;
    bit [17:0] words[8];
    bit [31:0] value;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < BANK_PATTERNS; a++)
      if (a % 5 != 2) begin
        tables.pattern[a] = tables.random_pattern(30);
        tables.pattern[a][15:0] = 16'h1234;
        tables.pattern[a][18 * 3 +: 16] = 16'h0777;
      end
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 40);
    stop_for_check();
    reg_write(`TAK_R_IRQ_MASK, 32'h1 << `TAK_F_CHECK_OVF);

    words = '{default: 18'h0};
    words[0] = 18'h3_1234;
    words[3] = 18'h0_0777;
    write_check_words(words);
    check_run(8'h09, "overflow", fired);
    if (fired <= 256) sb.error($sformatf("overflow check fires only %0d patterns", fired));
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF, 32'h1 << `TAK_F_CHECK_OVF, "STICKY after overflow");
    clocks(2);
    if (irq !== 1'b1) sb.error("irq low with CHECK_OVF sticky and masked in");

    // A check under 256 leaves the sticky bit as it is, W1C clears it
    check_words_of(1, words);
    write_check_words(words);
    check_run(8'hFF, "after overflow", fired);
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF, 32'h1 << `TAK_F_CHECK_OVF, "STICKY keeps CHECK_OVF");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    reg_write(`TAK_R_IRQ_MASK, 32'h0);
    reg_read(`TAK_R_STICKY, value);
    if (value[`TAK_F_CHECK_OVF]) sb.error("CHECK_OVF still set after W1C");

    set_run_quiet(1);
    random_events(4, 4, 0, 40);
  endtask

  // Starts that must be refused, each after a finished check with results
  // left unread, so that nothing else may change
  task automatic expect_refused(string name, bit [7:0] mask, int fired);
    bit [31:0] status;
    reg_write(`TAK_R_CHECK_CTRL, {23'h0, 1'b1, ~mask});
    reg_read(`TAK_R_CHECK_STATUS, status);
    if (status[18:16] != 3'b110 || int'(status[12:0]) != fired)
      sb.error($sformatf("%s: CHECK_STATUS %08x after a refused start, expected done and refused with %0d fired",
                         name, status, fired));
    expect_reg(`TAK_R_CHECK_CTRL, mask, 32'hFFFF_FFFF, {name, ": CHECK_CTRL mask after a refused start"});
    read_check_results(fired, fired > 0 ? 1 : 0, fired < 256 ? fired : 256, name);
  endtask

  task automatic prepare_refusal(bit [7:0] mask, int address, output int fired);
    bit [17:0] words[8];
    check_words_of(address, words);
    write_check_words(words);
    check_run_keep(mask, fired);
  endtask

  // A check whose results stay in the FIFO except the first
  task automatic check_run_keep(bit [7:0] mask, output int fired);
    bit [31:0] status;
    fired = tak_model_check(packed_check_words(), int'(mask));
    reg_write(`TAK_R_CHECK_CTRL, {23'h0, 1'b1, mask});
    wait_check_idle(status);
    if (status[18:16] != 3'b010 || int'(status[12:0]) != fired)
      sb.error($sformatf("CHECK_STATUS %08x, expected done with %0d fired", status, fired));
    if (fired > 0) begin
      bit [31:0] value;
      reg_read(`TAK_R_CHECK_RESULT, value);
      if (value != (32'h8000_0000 | 32'(tak_model_check_address(0))))
        sb.error($sformatf("first CHECK_RESULT %08x, expected address %0d", value, tak_model_check_address(0)));
    end
  endtask

  task automatic test_diag_check_refuse();
    load_beat_t beats[$];
    bit [31:0] status;
    bit [17:0] words[8];
    int fired;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < 300; a++) tables.pattern[a][15:0] = 16'h2222;
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 40);
    stop_for_check();

    // Run set
    prepare_refusal(8'h03, 10, fired);
    set_run(1);
    expect_refused("run set", 8'h03, fired);
    set_run(0);

    // Datapath busy behind a held m_track
    prepare_refusal(8'hFF, 20, fired);
    set_run_quiet(1);
    track_hold = 1;
    random_events(3, 5, 0, 0);
    wait_sent();
    set_run_quiet(0);
    reg_read(`TAK_R_STATUS, status);
    if (status[0]) sb.error($sformatf("STATUS %08x: idle with m_track held", status));
    expect_refused("datapath busy", 8'hFF, fired);
    track_hold = 0;
    wait_drained(50);
    wait_status_idle();

    // Load packet open: the header alone, the rest after the refusal
    prepare_refusal(8'hFF, 30, fired);
    tables.pack_sectors(beats, 0, 4);
    load_queue.push_back(beats[0]);
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    reg_read(`TAK_R_STATUS, status);
    if (!status[3]) sb.error($sformatf("STATUS %08x: no packet open after a header", status));
    expect_refused("load packet open", 8'hFF, fired);
    beats.delete(0);
    load(beats);

    // Check busy: the second start meets a check of 300 roads
    words = '{default: 18'h0};
    words[0] = 18'h2222;
    write_check_words(words);
    fired = tak_model_check(packed_check_words(), 1);
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h1FF));
    reg_read(`TAK_R_CHECK_STATUS, status);
    if (!status[18]) sb.error($sformatf("CHECK_STATUS %08x: start during a busy check not refused", status));
    wait_check_idle(status);
    if (status[18:16] != 3'b110 || int'(status[12:0]) != fired)
      sb.error($sformatf("CHECK_STATUS %08x after the busy check, expected done, refused, %0d fired", status, fired));
    read_check_results(fired, 0, fired < 256 ? fired : 256, "busy check");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // An accepted start clears refused
    check_words_of(40, words);
    write_check_words(words);
    check_run(8'hFF, "after refusals", fired);

    // A load waits for a busy check
    words = '{default: 18'h0};
    words[0] = 18'h2222;
    write_check_words(words);
    fired = tak_model_check(packed_check_words(), 1);
    beats.delete();
    tables.pack_sectors(beats, 0, 8);
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));
    begin
      longint load_start = 0;
      longint busy_seen = 0;
      fork
        load(beats);
        begin
          while (!(load_valid && s_load_tready)) @(posedge clk);
          load_start = cycle;
        end
        begin
          int id;
          do begin
            id = axi_submit(0, `TAK_R_CHECK_STATUS, 0);
            axi_wait(id);
            status = axi_result[id];
            if (status[16]) busy_seen = axi_accept_cycle[id];
          end while (status[16]);
        end
      join
      if (busy_seen == 0) sb.error("the check was over before the load came");
      if (load_start <= busy_seen)
        sb.error($sformatf("s_load took a beat at cycle %0d, the check was busy at %0d", load_start, busy_seen));
    end
    read_check_results(fired, 0, 256, "check with a load waiting");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // Events wait for a busy check, and the check gives its full result
    sb.sticky_ignore |= 32'h1 << `TAK_F_CHECK_OVF;
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));
    set_run(1);
    random_events(3, 5, 0, 0);
    wait_check_idle(status);
    if (status[18:16] != 3'b010 || int'(status[12:0]) != fired)
      sb.error($sformatf("CHECK_STATUS %08x with events waiting, expected done with %0d fired", status, fired));
    read_check_results(fired, 0, 256, "check with events waiting");
    wait_drained(50);
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    stop_for_check();

    set_run_quiet(1);
    random_events(6, 5, 0, 40);
  endtask

  // Flush and port reset during a long check
  task automatic test_diag_check_flush();
    bit [31:0] status;
    bit [31:0] value;
    bit [17:0] words[8];
    int fired;
    int stored;
    int kept = 0;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < BANK_PATTERNS; a++) tables.pattern[a][15:0] = 16'h3333;
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 40);
    stop_for_check();

    words = '{default: 18'h0};
    words[0] = 18'h1_3333;
    write_check_words(words);
    fired = tak_model_check(packed_check_words(), 1);
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));
    do reg_read(`TAK_R_CHECK_STATUS, status); while (status[16] && status[12:0] < 64);
    if (!status[16]) sb.error($sformatf("CHECK_STATUS %08x: the check ended before the flush", status));
    expect_reg(`TAK_R_STATUS, 32'h10, 32'h11, "STATUS busy and idle bits during a check");
    axi_wait(axi_submit(1, `TAK_R_CTRL, 32'h2));
    wait_flush_done();
    reg_read(`TAK_R_CHECK_STATUS, status);
    $display("check flushed with %0d of %0d fired, CHECK_STATUS %08x", status[12:0], fired, status);
    if (status[17:16] != 2'b00) sb.error($sformatf("CHECK_STATUS %08x after a flush: busy or done", status));
    if (int'(status[12:0]) >= fired)
      sb.error($sformatf("CHECK_STATUS %08x: the flush did not cut the check of %0d", status, fired));
    stored = int'(status[12:0]) < 256 ? int'(status[12:0]) : 256;
    read_check_results(fired, 0, stored, "flushed check");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // Events after the flush, then a check that runs to the end
    set_run_quiet(1);
    random_events(4, 4, 0, 40);
    stop_for_check();
    check_words_of(7, words);
    write_check_words(words);
    check_run(8'hFF, "after the flush", fired);

    // Port reset during a check
    words = '{default: 18'h0};
    words[0] = 18'h3333;
    write_check_words(words);
    axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));
    clocks(3);
    port_reset(8);
    expect_reg(`TAK_R_CHECK_STATUS, 32'h0, 32'hFFFF_FFFF, "CHECK_STATUS after the port reset");
    expect_reg(`TAK_R_CHECK_CTRL, 32'h0, 32'hFFFF_FFFF, "CHECK_CTRL after the port reset");
    for (int k = 0; k < 8; k++)
      expect_reg(12'(`TAK_R_CHECK_WORD0 + 4 * k), 32'h0, 32'hFFFF_FFFF, $sformatf("CHECK_WORD%0d after the port reset", k));
    expect_reg(`TAK_R_CHECK_RESULT, 32'h0, 32'hFFFF_FFFF, "CHECK_RESULT after the port reset");
    expect_reg(`TAK_R_STICKY, 32'h0, 32'hFFFF_FFFF, "STICKY after the port reset");

    // Nothing is enabled until loaded again
    write_check_words(words);
    check_run(8'h01, "after the port reset, nothing loaded", fired);
    if (fired != 0) sb.error("model fires patterns after the port reset");
    load_tables(NUM_BANKS * BANK_PATTERNS);
    check_run(8'h01, "after the port reset and a load", fired);
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
    set_run_quiet(1);
    random_events(6, 4, 0, 40);
  endtask

  // A flush, then a one-cycle reset, right behind the start while the check event enters the bank
  task automatic test_diag_check_flush_early();
    bit [31:0] status;
    bit [17:0] words[8];
    int fired;
    int start_id;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < BANK_PATTERNS; a++) tables.pattern[a][15:0] = 16'h3333;
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 40);
    stop_for_check();

    words = '{default: 18'h0};
    words[0] = 18'h3333;
    write_check_words(words);
    for (int delay = 0; delay < 8; delay++) begin
      start_id = axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101);
      clocks(delay);
      axi_wait(axi_submit(1, `TAK_R_CTRL, 32'h2));
      axi_wait(start_id);
      wait_flush_done();
      reg_read(`TAK_R_CHECK_STATUS, status);
      if (status[18]) sb.error($sformatf("CHECK_STATUS %08x: start refused, delay %0d", status, delay));
      if (status[17:16] != 2'b00)
        sb.error($sformatf("CHECK_STATUS %08x after a flush %0d cycles behind the start", status, delay));
      wait_status_idle();
    end
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // A whole check
    check_words_of(5, words);
    write_check_words(words);
    check_run(8'hFF, "after the early flushes", fired);
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // A one-cycle port reset while the check event enters the bank
    for (int delay = 0; delay < 12; delay++) begin
      write_check_words(words);
      void'(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h1FF));
      clocks(delay);
      port_reset(1);

      // The start write may land before the reset or after it, on an empty bank
      wait_status_idle();
      reg_read(`TAK_R_CHECK_STATUS, status);
      if (status != 32'h0 && status != 32'h2_0000)
        sb.error($sformatf("CHECK_STATUS %08x after a one-cycle reset %0d cycles behind the start",
                           status, delay));
    end

    // Loaded again, a check and events
    load_tables(NUM_BANKS * BANK_PATTERNS);
    write_check_words(words);
    check_run(8'hFF, "after the resets", fired);
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
    set_run_quiet(1);
    random_events(6, 4, 0, 40);
  endtask

  // ------------------------------------------------------------------
  // Spy buffers
  // ------------------------------------------------------------------
  spy_entry_t tap_entries[SPY_TAPS][$];
  bit [31:0]  tap_control[SPY_TAPS];
  bit [31:0]  tap_status[SPY_TAPS];

  task automatic spy_read_tap(int tap);
    bit [31:0] control;
    bit [31:0] status;
    int count;
    int first;
    int ids[$];
    reg_write(`TAK_R_SPY_CTRL, tap);
    reg_read(`TAK_R_SPY_CTRL, control);
    reg_read(`TAK_R_SPY_STATUS, status);
    tap_control[tap] = control;
    tap_status[tap] = status;
    if (control[3:0] != 4'(tap)) sb.error($sformatf("SPY_CTRL %08x after selecting tap %0d", control, tap));
    count = control[9] ? SPY_DEPTH : int'(control[31:16]);
    first = control[9] ? int'(control[31:16]) : 0;
    tap_entries[tap].delete();
    for (int i = 0; i < count; i++)
      for (int w = 0; w < entry_words(tap); w++) begin
        void'(axi_submit(1, `TAK_R_SPY_ADDR, {12'h0, 4'(w), 16'((first + i) % SPY_DEPTH)}));
        ids.push_back(axi_submit(0, `TAK_R_SPY_DATA, 0));
      end
    for (int i = 0; i < count; i++) begin
      spy_entry_t entry = 0;
      for (int w = 0; w < entry_words(tap); w++) begin
        int id = ids[i * entry_words(tap) + w];
        axi_wait(id);
        entry[32 * w +: 32] = axi_result[id];
      end
      tap_entries[tap].push_back(entry);
    end
  endtask

  task automatic spy_read_all();
    for (int tap = 0; tap < SPY_TAPS; tap++) spy_read_tap(tap);
  endtask

  // A tap against the record. m_mon and m_track are known up to the
  // cycle of the freeze. The ingress pops at a time we do not know, so
  // each write count that fits the position is tried against the hits
  // accepted by then.
  task automatic spy_check_tap(int tap);
    int base = record_base[tap];
    int accepted = base;
    int count = tap_entries[tap].size();
    bit wrapped = tap_control[tap][9];
    int position = int'(tap_control[tap][31:16]);
    int candidates[$];
    int popped = -1;
    int first_bad = -1;
    int begins[$];
    int start = -1;
    bit [31:0] status = tap_status[tap];

    while (accepted < record_entry[tap].size() && record_cycle[tap][accepted] <= freeze_cycle) accepted++;
    if (tap == 9) accepted = freeze_index + 1;
    if (tap >= 8) candidates.push_back(accepted - base);
    else if (!wrapped) candidates.push_back(position);
    else
      for (int total = accepted - base; total >= SPY_DEPTH; total--)
        if (total % SPY_DEPTH == position) candidates.push_back(total);

    foreach (candidates[c]) begin
      int total = candidates[c];
      int bad = -1;
      if (total > accepted - base || total < count) continue;
      for (int i = 0; i < count && bad < 0; i++)
        if (tap_entries[tap][i] != record_entry[tap][base + total - count + i]) bad = i;
      if (bad < 0) begin
        popped = total;
        break;
      end
      if (first_bad < 0) first_bad = bad;
    end

    if (popped < 0) begin
      sb.error($sformatf("spy tap %0d: %0d entries, position %0d, wrapped %0d, match no window of the %0d words recorded by the freeze",
                         tap, count, position, wrapped, accepted - base));
      if (first_bad >= 0 && candidates.size() > 0) begin
        int index = base + candidates[0] - count + first_bad;
        $display("  entry %0d: seen     %s", first_bad, entry_text(tap, tap_entries[tap][first_bad]));
        if (index >= 0 && index < record_entry[tap].size())
          $display("  entry %0d: expected %s", first_bad, entry_text(tap, record_entry[tap][index]));
      end
      return;
    end
    if (tap >= 8 && (wrapped != (popped >= SPY_DEPTH) || position != popped % SPY_DEPTH))
      sb.error($sformatf("spy tap %0d: SPY_CTRL %08x after %0d words", tap, tap_control[tap], popped));
    if (tap == 9 && count > 0 && tap_entries[tap][count - 1] != record_entry[9][freeze_index])
      sb.error("spy tap 9: the last entry is not the end-event word that froze the spy");

    // Newest of the last kept events with the failing tag
    for (int i = base; i < base + popped; i++)
      if (i == base || entry_last(tap, record_entry[tap][i - 1])) begin
        begins.push_back(i);
        if (begins.size() > SPY_KEPT_EVENTS) void'(begins.pop_front());
      end
    foreach (begins[b]) if (entry_tag(tap, record_entry[tap][begins[b]]) == freeze_tag) start = begins[b];

    if (!status[0] || status[15:8] != freeze_tag)
      sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, expected frozen with tag %0d", tap, status, freeze_tag));
    if (start < 0) begin
      if (!status[2]) sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, the failing tag is not kept", tap, status));
      $display("spy tap %0d: %0d entries, no event with the failing tag", tap, count);
    end else begin
      // The start entry itself goes only with the write one depth after it
      bit overwritten = (base + popped - start) > SPY_DEPTH;
      int length = 0;
      while (start + length < base + popped && !entry_last(tap, record_entry[tap][start + length])) length++;
      if (tap < 8 && start + length >= base + popped && !record_entry[9][freeze_index][16 + `TAK_F_TIMEOUT])
        sb.error($sformatf("spy tap %0d: the failing event had not ended at the freeze", tap));
      if (status[2:1] != {1'b0, overwritten} || int'(status[31:16]) != (start - base) % SPY_DEPTH)
        sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, expected start %0d, overwritten %0d", tap, status,
                           (start - base) % SPY_DEPTH, overwritten));
      $display("spy tap %0d: %0d entries, failing event at %0d, %0d words%0s", tap, count,
               (start - base) % SPY_DEPTH, length + 1, overwritten ? ", overwritten" : "");
    end
  endtask

  task automatic spy_check_all();
    if (!freeze_seen) begin
      sb.error("no end-event word with a flag in FREEZE_MASK was sent");
      return;
    end
    spy_read_all();
    for (int tap = 0; tap < SPY_TAPS; tap++) spy_check_tap(tap);
  endtask

  // A second read after more traffic must give the same buffers
  task automatic spy_check_unchanged(string when);
    spy_entry_t saved[SPY_TAPS][$];
    bit [31:0] saved_control[SPY_TAPS];
    bit [31:0] saved_status[SPY_TAPS];
    saved = tap_entries;
    saved_control = tap_control;
    saved_status = tap_status;
    spy_read_all();
    for (int tap = 0; tap < SPY_TAPS; tap++) begin
      if (tap_control[tap] != saved_control[tap] || tap_status[tap] != saved_status[tap])
        sb.error($sformatf("spy tap %0d %s: SPY_CTRL %08x SPY_STATUS %08x, before %08x %08x", tap, when,
                           tap_control[tap], tap_status[tap], saved_control[tap], saved_status[tap]));
      else begin
        int changed = 0;
        foreach (saved[tap][i]) if (tap_entries[tap][i] != saved[tap][i]) changed++;
        if (changed > 0) sb.error($sformatf("spy tap %0d %s: %0d entries changed", tap, when, changed));
      end
    end
  endtask

  // Release with the block idle, so that every tap starts at the next
  // word the port takes
  task automatic spy_release();
    wait_drained(50);
    reg_write(`TAK_R_SPY_CTRL, 32'h100);
    freeze_seen = 0;
    outside_mask_events = 0;
    for (int tap = 0; tap < SPY_TAPS; tap++) record_base[tap] = record_entry[tap].size();
    spy_expect_recording("after the release");
  endtask

  task automatic spy_expect_recording(string when);
    bit [31:0] value;
    expect_reg(`TAK_R_STATUS, 32'h0, 32'h20, {"STATUS frozen bit ", when});
    for (int tap = 0; tap < SPY_TAPS; tap++) begin
      reg_write(`TAK_R_SPY_CTRL, tap);
      expect_reg(`TAK_R_SPY_CTRL, tap, 32'hFFFF_FFFF, $sformatf("SPY_CTRL of tap %0d %s", tap, when));
      expect_reg(`TAK_R_SPY_STATUS, 32'h0, 32'hFFFF_FFFF, $sformatf("SPY_STATUS of tap %0d %s", tap, when));
    end
    reg_write(`TAK_R_SPY_ADDR, 32'h0);
    expect_reg(`TAK_R_SPY_DATA, 32'h0, 32'hFFFF_FFFF, {"SPY_DATA while recording ", when});
  endtask

  // Reads that return 0 while frozen
  task automatic spy_expect_zero_reads();
    reg_write(`TAK_R_SPY_CTRL, 32'd9);
    reg_write(`TAK_R_SPY_ADDR, SPY_DEPTH);
    expect_reg(`TAK_R_SPY_DATA, 32'h0, 32'hFFFF_FFFF, "SPY_DATA at an entry position beyond the depth");
    reg_write(`TAK_R_SPY_CTRL, 32'd12);
    reg_write(`TAK_R_SPY_ADDR, 32'h0);
    expect_reg(`TAK_R_SPY_DATA, 32'h0, 32'hFFFF_FFFF, "SPY_DATA of tap select 12");
  endtask

  function automatic tak_event parity_event(bit [7:0] tag);
    tak_event ev = gen.random_event(tag, 4, shadow1[15:0]);
    int layer = urange(0, 7);
    int index;
    while (ev.hits[layer].size() < 3) gen.add_noise(ev, layer);
    index = urange(0, ev.hits[layer].size() - 1);
    ev.hits[layer][index][31] = ~ev.hits[layer][index][31];
    return ev;
  endfunction

  task automatic spy_bring_up(int timeout = 8000, bit monitor = 1);
    random_tables();
    gen.upstream_percent = 10;
    bring_up(BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, monitor, 16, 0), mode1(16'h0, 256), timeout);
  endtask

  task automatic expect_outside_flags();
    if (outside_mask_events == 0) sb.error("no event with a flag outside FREEZE_MASK came before the failing one");
  endtask

  // A parity error freezes the spy. A second parity error, more traffic
  // and a flush leave it frozen, and a release records again.
  task automatic test_diag_spy_parity();
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_PARITY);
    random_events(12, 5, 0, 40);
    send_next(parity_event(next_tag));
    random_events(5, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    expect_outside_flags();
    spy_check_all();
    spy_expect_zero_reads();

    send_next(parity_event(next_tag));
    random_events(6, 5, 0, 40);
    wait_drained(50);
    random_events(4, 5, 0, 40);
    clocks(urange(50, 200));
    flush_datapath();
    random_events(4, 5, 0, 40);
    wait_drained(50);
    expect_reg(`TAK_R_STATUS, 32'h20, 32'h20, "STATUS frozen bit after a flush");
    spy_check_unchanged("after more traffic and a flush");

    clear_status();
    spy_release();
    random_events(20, 5, 0, 40);
    send_next(parity_event(next_tag));
    random_events(3, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    spy_check_all();
    spy_release();
  endtask

  // A layer that ends late is closed by the timeout. The monitor is off,
  // so m_mon has no event with the failing tag.
  task automatic test_diag_spy_timeout();
    tak_event ev;
    bit [7:0] tag;
    max_cycles = 3000000;
    spy_bring_up(150, 0);
    set_freeze_mask(32'h1 << `TAK_F_TIMEOUT);
    random_events(10, 5, 0, 20);
    wait_drained(50);
    tag = next_tag;
    ev = gen.random_event(tag, 4, shadow1[15:0]);
    ev.end_gap[5] = 900;
    send_next(ev);
    for (int l = 0; l < 8; l++) if (l != 5) while (!tag_ended[l][tag]) @(posedge clk);
    tak_model_timeout_after(5, tag, ev.hits[5].size());
    wait_sent();
    random_events(4, 5, 0, 20);
    wait_drained(50);
    wait_spy_frozen();
    expect_outside_flags();
    spy_check_all();
    random_events(4, 5, 0, 20);
    wait_drained(50);
    spy_check_unchanged("after more traffic");
    spy_release();
  endtask

  // One sector with constants that saturate every fit. The others are
  // zero, so that no other event sets FIT_SAT.
  task automatic test_diag_spy_fitsat();
    tak_event ev;
    int address;
    max_cycles = 3000000;
    random_tables();
    tables.random_sectors(BANK_PATTERNS, 7);
    for (int s = 0; s < 7; s++) tables.cset[s] = 0;
    tables.cset[7] = tables.make_cset(17, 4, 0, 4, 131071);
    tables.sectors_used = 8;
    do address = urange(0, BANK_PATTERNS - 1); while (tables.pattern[address] == 0);
    tables.sector[address] = 8'd7;
    gen.upstream_percent = 10;
    bring_up(BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    set_freeze_mask(32'h1 << `TAK_F_FIT_SAT);
    random_events(10, 5, 0, 40);
    ev = gen.random_event(next_tag, 3, shadow1[15:0]);
    gen.plant(ev, address, 8'hFF, 1, 1, 0);
    ev.shuffle_hits();
    send_next(ev);
    random_events(4, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    expect_outside_flags();
    spy_check_all();
    spy_release();
  endtask

  // A layer over the hit cap, longer than a tap: the start is overwritten
  task automatic test_diag_spy_hitcap();
    tak_event ev;
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_HIT_CAP);
    random_events(10, 5, 0, 40);
    ev = gen.random_event(next_tag, 3, shadow1[15:0]);
    while (ev.hits[4].size() < 280) gen.add_noise(ev, 4);
    send_next(ev);
    random_events(3, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    spy_check_all();
    reg_write(`TAK_R_SPY_CTRL, 32'd4);
    expect_reg(`TAK_R_SPY_STATUS, 32'h3, 32'h3, "SPY_STATUS of the layer over the hit cap");
    spy_release();
  endtask

  // Port reset while recording and while frozen
  task automatic reset_quiet();
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    port_reset(8);
    for (int l = 0; l < 8; l++) begin
      hit_queue[l].delete();
      lane_in_event[l] = 0;
    end
    hit_hold = 0;
  endtask

  task automatic test_diag_spy_reset();
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_PARITY);
    track_ready_percent = 70;
    random_events(12, 5, 0, 40);
    clocks(urange(100, 300));
    reset_quiet();
    spy_expect_recording("after the port reset");
    expect_reg(`TAK_R_FREEZE_MASK, 32'h0, 32'hFFFF_FFFF, "FREEZE_MASK after the port reset");

    load_tables(BANK_PATTERNS);
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
    set_freeze_mask(32'h1 << `TAK_F_PARITY);
    set_run(1);
    random_events(6, 5, 0, 40);
    send_next(parity_event(next_tag));
    random_events(6, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    spy_check_all();

    // Frozen, then reset
    reset_quiet();
    spy_expect_recording("after a port reset while frozen");
    load_tables(BANK_PATTERNS);
    commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
    set_run(1);
    random_events(6, 5, 0, 40);
  endtask

  // A flush that cuts an m_track frame freezes on FLUSHED, so the closing
  // end-event word must be recorded
  task automatic test_diag_spy_flushed();
    longint start;
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_FLUSHED);
    random_events(8, 5, 0, 40);
    start = cycle;
    forever begin
      track_hold_after = 2;
      while (!(track_hold && m_track_tvalid)) begin
        if (queued_words() < 20) send_next(gen.random_event(next_tag, 6, shadow1[15:0]));
        @(posedge clk);
        if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_track never stalled inside a frame");
      end
      if (!m_track_tlast) break;
      track_hold_after = 0;
      track_hold = 0;
      @(posedge clk);
    end
    clocks(100);
    fork
      flush_datapath();
      begin
        clocks(urange(20, 100));
        track_hold_after = 0;
        track_hold = 0;
      end
    join
    wait_spy_frozen();
    spy_check_all();
    if (freeze_seen && !record_entry[9][freeze_index][16 + `TAK_F_FLUSHED])
      sb.error("the freeze was not taken by the FLUSHED end-event word");
    random_events(6, 5, 0, 40);
    wait_drained(50);
    spy_check_unchanged("after the flush and more traffic");
    spy_release();
  endtask

  // ------------------------------------------------------------------
  // Byte strobes
  // ------------------------------------------------------------------
  bit [3:0] strobe_patterns[$] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hC, 4'h0, 4'h6, 4'h9, 4'h5, 4'hA};

  // A plain read-write register: each partial write merges into the
  // value the testbench holds
  task automatic strobe_register(bit [11:0] address, bit [31:0] writable, bit model_knows, string name);
    bit [31:0] value = $urandom & writable;
    bit [31:0] seen;
    int wrong = 0;
    reg_write(address, value);
    reg_read(address, seen);
    if (seen != value) begin
      sb.error($sformatf("%s: full write of %08x reads %08x", name, value, seen));
      return;
    end
    foreach (strobe_patterns[i]) begin
      bit [3:0] strobe = strobe_patterns[i];
      bit [31:0] data = $urandom;
      bit [31:0] merged = ((value & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))) & writable;
      partial_write(address, data, strobe, model_knows ? address : UNMAPPED, merged);
      reg_read(address, seen);
      if (seen != merged && wrong++ == 0)
        sb.error($sformatf("%s: %08x written with strobes %04b over %08x reads %08x, expected %08x", name,
                           data, strobe, value, seen, merged));
      value = seen;
    end
    if (wrong > 1) sb.error($sformatf("%s: %0d of %0d partial writes wrong", name, wrong, strobe_patterns.size()));
  endtask

  task automatic test_diag_strobe();
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] counts_before[COUNTERS];
    bit [31:0] counts_after[COUNTERS];
    bit [17:0] words[8];
    bit [7:0] generation;
    int fired;
    load_beat_t beats[$];
    max_cycles = 2000000;
    spy_bring_up();
    random_events(5, 5, 0, 40);
    wait_drained(50);

    // Plain fields
    strobe_register(`TAK_R_MODE0, 32'h0FFF_FFFF, 1, "MODE0");
    strobe_register(`TAK_R_MODE1, 32'h01FF_FFFF, 1, "MODE1");
    strobe_register(`TAK_R_TIMEOUT, 32'h0000_FFFF, 1, "TIMEOUT");
    strobe_register(`TAK_R_IRQ_MASK, 32'hFFFF_FFFF, 1, "IRQ_MASK");
    strobe_register(`TAK_R_FREEZE_MASK, 32'hFFFF_FFFF, 1, "FREEZE_MASK");
    for (int k = 0; k < 8; k++)
      strobe_register(12'(`TAK_R_CHECK_WORD0 + 4 * k), 32'h0003_FFFF, 0, $sformatf("CHECK_WORD%0d", k));
    strobe_register(`TAK_R_SPY_ADDR, 32'h000F_FFFF, 0, "SPY_ADDR");
    reg_write(`TAK_R_IRQ_MASK, 32'h0);
    reg_write(`TAK_R_FREEZE_MASK, 32'h0);
    reg_write(`TAK_R_TIMEOUT, 32'd8000);
    reg_write(`TAK_R_MODE0, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0));
    reg_write(`TAK_R_MODE1, mode1(16'h0, 256));

    // CTRL: commands need byte 0, and byte 0 always writes run
    read_counters(counts_before);
    reg_read(`TAK_R_STATUS, status);
    if (status[31:24] == 0) sb.error("expected tag 0 before the CTRL writes, a flush would not show");
    partial_write(`TAK_R_CTRL, 32'hFFFF_FF06, 4'hE, UNMAPPED, 0);
    partial_write(`TAK_R_CTRL, 32'h0000_0006, 4'h0, UNMAPPED, 0);
    read_counters(counts_after);
    for (int k = 0; k < COUNTERS; k++)
      if (counts_after[k] != counts_before[k]) sb.error($sformatf("COUNTER%0d changed by a CTRL write without byte 0", k));
    expect_reg(`TAK_R_CTRL, 32'h1, 32'h7, "CTRL after writes without byte 0");
    expect_reg(`TAK_R_STATUS, status, 32'hFF00_0004, "STATUS after CTRL writes without byte 0");
    partial_write(`TAK_R_CTRL, 32'hFFFF_FF05, 4'h1, `TAK_R_CTRL, 32'h5);
    read_counters(counts_after);
    if (counts_after[0] != 0) sb.error($sformatf("EVENTS reads %0d after a counter clear on byte 0", counts_after[0]));
    partial_write(`TAK_R_CTRL, 32'hFFFF_FF00, 4'h1, `TAK_R_CTRL, 32'h0);
    expect_reg(`TAK_R_CTRL, 32'h0, 32'h7, "CTRL after run cleared on byte 0");
    partial_write(`TAK_R_CTRL, 32'h0000_0003, 4'h1, `TAK_R_CTRL, 32'h3);
    wait_flush_done();
    expect_reg(`TAK_R_STATUS, 32'h0, 32'hFF00_0000, "expected tag after a flush on byte 0");
    expect_reg(`TAK_R_CTRL, 32'h1, 32'h7, "CTRL after a flush with run on byte 0");
    random_events(4, 5, 0, 40);
    wait_drained(50);

    // COMMIT needs bytes 0 and 1
    reg_write(`TAK_R_MODE0, mode0(7, 8'h0, 1, 0, 1, 1, 12, 3));
    reg_read(`TAK_R_STATUS, status);
    generation = status[23:16];
    foreach (strobe_patterns[i])
      if (strobe_patterns[i][1:0] != 2'b11) begin
        partial_write(`TAK_R_COMMIT, 32'h0000_0000 | $urandom_range(255), strobe_patterns[i], UNMAPPED, 0);
        reg_read(`TAK_R_STATUS, status);
        if (status[23:16] != generation || status[1])
          sb.error($sformatf("STATUS %08x after a COMMIT with strobes %04b", status, strobe_patterns[i]));
      end
    partial_write(`TAK_R_COMMIT, 32'hFFFF_FE00, 4'h3, `TAK_R_COMMIT, 32'h0);
    schedule_pending = 1;
    schedule_by_tag = 0;
    schedule_next_eight = 1;
    reg_read(`TAK_R_STATUS, status);
    if (status[23:16] != generation + 8'd1)
      sb.error($sformatf("STATUS %08x after a COMMIT on bytes 0 and 1, generation was %0d", status, generation));
    expect_reg(`TAK_R_PEND_MODE0, mode0(7, 8'h0, 1, 0, 1, 1, 12, 3), 32'hFFFF_FFFF, "PEND_MODE0 after the commit");
    random_events(4, 5, 0, 40);
    wait_drained(50);

    // STICKY: flags in bytes 0, 1 and 2
    set_run(0);
    tables.header(beats, 9, 0, 1);
    tables.data_beat(beats, 64'h0, 1);
    tables.header(beats, 2, 5000, 1);
    tables.data_beat(beats, 64'h0, 1);
    load(beats);
    set_run_quiet(1);
    begin
      tak_event ev = parity_event(next_tag);
      ev.upstream[2] = 8'h11;
      ev.add(3, 8'(tables.modules_per_layer - 1), 16'h0);
      send_next(ev);
    end
    wait_drained(50);
    reg_read(`TAK_R_STICKY, value);
    if ((value & 32'h0003_0141) != 32'h0003_0141)
      sb.error($sformatf("STICKY %08x, the test expects bits 0, 6, 8, 16 and 17", value));
    foreach (strobe_patterns[i]) begin
      bit [31:0] expected = value & ~strobe_mask(strobe_patterns[i]);
      partial_write(`TAK_R_STICKY, 32'hFFFF_FFFF, strobe_patterns[i], `TAK_R_STICKY, strobe_mask(strobe_patterns[i]));
      reg_read(`TAK_R_STICKY, value);
      if (value != expected)
        sb.error($sformatf("STICKY %08x after W1C with strobes %04b, expected %08x", value, strobe_patterns[i], expected));
      if (value == 0) break;
    end

    // CHECK_CTRL: start needs byte 1, the mask byte 0
    stop_for_check();
    check_words_of(urange(0, BANK_PATTERNS - 1), words);
    write_check_words(words);
    reg_write(`TAK_R_CHECK_CTRL, 32'h0000_0000);
    partial_write(`TAK_R_CHECK_CTRL, 32'hFFFF_FF3F, 4'h1, UNMAPPED, 0);
    expect_reg(`TAK_R_CHECK_CTRL, 32'h3F, 32'hFFFF_FFFF, "CHECK_CTRL after byte 0");
    expect_reg(`TAK_R_CHECK_STATUS, 32'h0, 32'hFFFF_FFFF, "CHECK_STATUS after a start without byte 1");
    partial_write(`TAK_R_CHECK_CTRL, 32'hFFFF_FFC0, 4'hC, UNMAPPED, 0);
    expect_reg(`TAK_R_CHECK_STATUS, 32'h0, 32'hFFFF_FFFF, "CHECK_STATUS after a start without byte 1");
    fired = tak_model_check(packed_check_words(), 32'h3F);
    partial_write(`TAK_R_CHECK_CTRL, 32'hFFFF_FFC0, 4'h2, UNMAPPED, 0);
    wait_check_idle(status);
    if (status[18:16] != 3'b010 || int'(status[12:0]) != fired)
      sb.error($sformatf("CHECK_STATUS %08x after a start on byte 1, expected done with %0d fired", status, fired));
    read_check_results(fired, 0, fired < 256 ? fired : 256, "start on byte 1");
    expect_reg(`TAK_R_CHECK_CTRL, 32'h3F, 32'hFFFF_FFFF, "CHECK_CTRL after a start on byte 1");
    set_run_quiet(1);

    // SPY_CTRL: release needs byte 1, the tap select byte 0
    set_freeze_mask(32'h1 << `TAK_F_PARITY);
    send_next(parity_event(next_tag));
    wait_drained(50);
    wait_spy_frozen();
    reg_write(`TAK_R_SPY_CTRL, 32'h0);
    partial_write(`TAK_R_SPY_CTRL, 32'hFFFF_FF05, 4'h1, UNMAPPED, 0);
    partial_write(`TAK_R_SPY_CTRL, 32'hFFFF_FFFF, 4'hC, UNMAPPED, 0);
    partial_write(`TAK_R_SPY_CTRL, 32'hFFFF_FFFF, 4'h0, UNMAPPED, 0);
    expect_reg(`TAK_R_SPY_CTRL, 32'h5, 32'h10F, "SPY_CTRL after writes without byte 1");
    expect_reg(`TAK_R_STATUS, 32'h20, 32'h20, "STATUS frozen bit after writes without byte 1");
    partial_write(`TAK_R_SPY_CTRL, 32'hFFFF_FFF0, 4'h2, UNMAPPED, 0);
    expect_reg(`TAK_R_STATUS, 32'h0, 32'h20, "STATUS frozen bit after a release on byte 1");
    expect_reg(`TAK_R_SPY_CTRL, 32'h5, 32'h10F, "SPY_CTRL tap select after a release on byte 1");
    set_freeze_mask(32'h0);
    random_events(4, 5, 0, 40);
  endtask

  // ------------------------------------------------------------------
  // Load packet held open across a run
  // ------------------------------------------------------------------
  localparam int OPEN_BASE = 40;
  localparam int OPEN_ENTRIES = 8;
  localparam int OPEN_FIRST = 3;

  longint load_accepts[$];
  longint end_word_cycle[256];

  always @(posedge clk)
    if (rst_n) begin
      if (load_valid && s_load_tready) load_accepts.push_back(cycle);
      if (m_track_tvalid && track_ready && m_track_tlast && m_track_tdata[255])
        end_word_cycle[m_track_tdata[`TAK_EE_TAG]] = cycle;
    end

  function automatic bit [143:0] open_word(int address, int offset);
    bit [143:0] word = 0;
    for (int l = 0; l < 8; l++) word[18 * l +: 16] = 16'(address * 16 + l * 2 + offset);
    return word;
  endfunction

  // Header and the first entries go in with run clear. The later entries
  // overwrite patterns that the events in flight fire, so a write taken too
  // early changes their roads as well as breaking the order checked below.
  task automatic test_diag_load_run();
    load_beat_t beats[$];
    bit [143:0] new_words[OPEN_ENTRIES];
    int planted[4][$] = '{'{10, 41, 43}, '{12, 44, 45}, '{40, 46, 47}, '{44, 47}};
    int expected[$];
    bit [7:0] tags[3];
    bit [31:0] status;
    longint run_cycle;
    longint last_end = 0;
    int late_beats = 0;
    tak_event ev;
    max_cycles = 100000 + 20 * PATTERNS;
    end_word_cycle = '{default: 0};

    // Old bank and the words the packet brings
    tables.regular_modules(8);
    foreach (planted[e]) foreach (planted[e][i]) begin
      tables.pattern[planted[e][i]] = open_word(planted[e][i], 100);
      tables.sector[planted[e][i]] = 8'(planted[e][i] % 4);
    end
    for (int i = 0; i < OPEN_ENTRIES; i++) new_words[i] = open_word(OPEN_BASE + i, 9000);
    tables.sectors_used = 4;
    tables.random_csets(4, 11);
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 1024);
    set_run(0);
    wait_status_idle();

    // Open the packet
    tables.header(beats, 0, OPEN_BASE, OPEN_ENTRIES);
    for (int i = 0; i < OPEN_ENTRIES; i++) begin
      tables.data_beat(beats, new_words[i][63:0], 0);
      tables.data_beat(beats, new_words[i][127:64], 0);
      tables.data_beat(beats, {48'h0, new_words[i][143:128]}, i == OPEN_ENTRIES - 1);
    end
    begin
      load_beat_t head[$] = beats[0 : 3 * OPEN_FIRST];
      beats = beats[3 * OPEN_FIRST + 1 : $];
      load(head);
    end
    for (int i = 0; i < OPEN_FIRST; i++) tables.pattern[OPEN_BASE + i] = new_words[i];
    clocks(10);
    expect_reg(`TAK_R_STATUS, 32'h9, 32'h1D, "STATUS with the packet open");

    // Events held in flight behind stalled outputs
    track_hold = 1;
    mon_hold = 1;
    set_run(1);
    run_cycle = run_set_cycle;
    for (int e = 0; e < 3; e++) begin
      ev = new(next_tag);
      foreach (planted[e][i]) gen.plant(ev, planted[e][i], 8'hFF, 1, e == 1 ? 2 : 1, 0);
      ev.shuffle_hits();
      tags[e] = next_tag;
      send_next(ev);
    end
    wait_sent();
    clocks(200);
    set_run(0);
    foreach (beats[i]) load_queue.push_back(beats[i]);

    // Nothing may be taken while the outputs hold every event
    for (int i = 0; i < 6; i++) begin
      clocks(40);
      reg_read(`TAK_R_STATUS, status);
      if (status[0] || !status[3])
        sb.error($sformatf("STATUS %08x with events held and the packet open", status));
    end
    foreach (load_accepts[i])
      if (load_accepts[i] > run_cycle)
        sb.error($sformatf("cycle %0d: s_load beat taken with events held", load_accepts[i]));

    // Slow drain while the rest of the packet is offered
    track_ready_percent = 25;
    mon_ready_percent = 25;
    track_hold = 0;
    mon_hold = 0;
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    track_ready_percent = 100;
    mon_ready_percent = 100;
    wait_drained(100);
    for (int i = OPEN_FIRST; i < OPEN_ENTRIES; i++) tables.pattern[OPEN_BASE + i] = new_words[i];

    // Every later beat after the last end-event word of the held events
    foreach (tags[e]) begin
      if (end_word_cycle[tags[e]] <= run_cycle)
        sb.error($sformatf("no end-event word for event %0d", tags[e]));
      else if (end_word_cycle[tags[e]] > last_end) last_end = end_word_cycle[tags[e]];
    end
    foreach (load_accepts[i])
      if (load_accepts[i] > run_cycle) begin
        late_beats++;
        if (load_accepts[i] <= last_end)
          sb.error($sformatf("cycle %0d: s_load beat taken before the last end-event word at cycle %0d",
                             load_accepts[i], last_end));
      end
    $display("load_run: run set at cycle %0d, last end-event word at %0d, %0d beats from cycle %0d", run_cycle,
             last_end, late_beats, late_beats > 0 ? load_accepts[load_accepts.size() - late_beats] : 0);
    if (late_beats != beats.size())
      sb.error($sformatf("%0d s_load beats taken after run was set, %0d offered", late_beats, beats.size()));
    expect_reg(`TAK_R_STATUS, 32'h1, 32'h1D, "STATUS after the packet");

    // New words fire, the overwritten ones do not
    set_run(1);
    ev = new(next_tag);
    foreach (planted[3][i]) gen.plant(ev, planted[3][i], 8'hFF, 1, 1, 0);
    tables.pattern[45] = open_word(45, 100);
    gen.plant(ev, 45, 8'hFF, 1, 1, 0);
    tables.pattern[45] = new_words[45 - OPEN_BASE];
    ev.shuffle_hits();
    send_next(ev);
    wait_drained(100);

    foreach (planted[e]) foreach (planted[e][i]) expected.push_back(planted[e][i]);
    if (road_log != expected)
      sb.error($sformatf("roads %p, planted %p", road_log, expected));
  endtask

  task automatic run_diag_test(string name);
    case (name)
      "diag_check": test_diag_check();
      "diag_check_ovf": test_diag_check_ovf();
      "diag_check_refuse": test_diag_check_refuse();
      "diag_check_flush": test_diag_check_flush();
      "diag_check_flush_early": test_diag_check_flush_early();
      "diag_spy_parity": test_diag_spy_parity();
      "diag_spy_timeout": test_diag_spy_timeout();
      "diag_spy_fitsat": test_diag_spy_fitsat();
      "diag_spy_hitcap": test_diag_spy_hitcap();
      "diag_spy_reset": test_diag_spy_reset();
      "diag_spy_flushed": test_diag_spy_flushed();
      "diag_strobe": test_diag_strobe();
      "diag_load_run": test_diag_load_run();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
