// Diagnosis tests of tb_tak_top: check-pattern, spy buffers and byte strobes

  import "DPI-C" function int tak_model_check(input bit [143:0] words, input int mask);
  import "DPI-C" function int tak_model_check_address(input int index);

  localparam int SPY_TAPS = 11;
  localparam int CHAIN_TAP = 10;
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
  bit [7:0]   record_event[8][$];
  bit [31:0]  freeze_mask = 0;
  bit         freeze_seen = 0;
  bit [7:0]   freeze_tag;
  longint     freeze_cycle;
  int         freeze_tap;
  int         freeze_index;
  int         outside_mask_events = 0;

  // A layer word belongs to the event current when the ingress pops it. The
  // testbench does not see the pops, so a test that sends a word with a
  // foreign tag names that word's event here before sending it.
  typedef struct {
    bit [7:0] word_tag;
    bit [7:0] event_tag;
  } rename_t;

  rename_t renames[8][$];

  function automatic void rename_word(int layer, bit [7:0] word_tag, bit [7:0] event_tag);
    rename_t entry;
    entry.word_tag = word_tag;
    entry.event_tag = event_tag;
    renames[layer].push_back(entry);
  endfunction

  function automatic void record_clear();
    for (int tap = 0; tap < SPY_TAPS; tap++) begin
      record_entry[tap].delete();
      record_cycle[tap].delete();
      record_base[tap] = 0;
    end
    for (int l = 0; l < 8; l++) begin
      record_event[l].delete();
      renames[l].delete();
    end
    freeze_mask = 0;
    freeze_seen = 0;
    outside_mask_events = 0;
  endfunction

  // Static block, so no declaration carries an initial value
  always @(posedge clk) begin
    spy_entry_t entry;
    bit [12:0]  flags;
    bit [4:0]   faults;
    bit [7:0]   name;
    bit         mon_freezes;
    if (!rst_n) record_clear();
    else begin
      for (int l = 0; l < 8; l++)
        if (hit_valid[l] && s_hit_tready[l]) begin
          entry = 0;
          entry[31:0] = hit_data[l];
          entry[40:32] = {hit_last[l], hit_tag[l]};
          name = hit_tag[l];
          foreach (renames[l][i])
            if (renames[l][i].word_tag == hit_tag[l]) begin
              name = renames[l][i].event_tag;
              renames[l].delete(i);
              break;
            end
          record_entry[l].push_back(entry);
          record_cycle[l].push_back(cycle);
          record_event[l].push_back(name);
        end
      if (s_chain_tvalid && s_chain_tready) begin
        entry = 0;
        entry[31:0] = s_chain_tdata;
        entry[40] = s_chain_tlast;
        record_entry[CHAIN_TAP].push_back(entry);
        record_cycle[CHAIN_TAP].push_back(cycle);
      end
      mon_freezes = 0;
      if (m_mon_tvalid && mon_ready) begin
        entry = 0;
        entry[31:0] = m_mon_tdata;
        entry[40] = m_mon_tlast;
        record_entry[8].push_back(entry);
        record_cycle[8].push_back(cycle);
        faults = m_mon_tdata[`TAK_ME_FAULTS];
        mon_freezes = m_mon_tlast && m_mon_tdata[31:30] == 2'd2 && !freeze_seen &&
                      (faults & freeze_mask[`TAK_F_CHAIN]) != 0;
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
            freeze_tap = 9;
            freeze_index = record_entry[9].size() - 1;
            $display("cycle %0d: end-event word of tag %0d with flags %04x freezes the spy", cycle,
                     freeze_tag, flags);
          end else if (flags != 0) outside_mask_events++;
        end
      end

      // m_track names the failing event when both ports freeze in one cycle
      if (mon_freezes && !freeze_seen) begin
        freeze_seen = 1;
        freeze_tag = m_mon_tdata[7:0];
        freeze_cycle = cycle;
        freeze_tap = 8;
        freeze_index = record_entry[8].size() - 1;
        $display("cycle %0d: merged end-event word of tag %0d with chain faults %05b freezes the spy", cycle,
                 freeze_tag, m_mon_tdata[`TAK_ME_FAULTS]);
      end
    end
  end

  function automatic bit entry_last(int tap, spy_entry_t entry);
    if (tap == 9) return entry[264];
    return entry[40];
  endfunction

  // Tag that names an event beginning at this entry
  function automatic bit [7:0] entry_tag(int tap, spy_entry_t entry);
    if (tap < 8) return entry[39:32];
    if (tap == 9) return entry[255] ? entry[7:0] : entry[`TAK_TK_TAG];
    return entry[31:30] == 2'd2 ? entry[7:0] : entry[20:13];
  endfunction

  // Event of a recorded word, and whether an event begins at it: in a layer
  // tap where the event changes, on m_mon and m_track after a tlast
  function automatic bit [7:0] record_name(int tap, int index);
    if (tap < 8) return record_event[tap][index];
    return entry_tag(tap, record_entry[tap][index]);
  endfunction

  function automatic bit record_begins(int tap, int index, int base);
    if (index == base) return 1;
    if (tap < 8) return record_event[tap][index] != record_event[tap][index - 1];
    return entry_last(tap, record_entry[tap][index - 1]);
  endfunction

  function automatic int entry_words(int tap);
    return tap == 9 ? 9 : 2;
  endfunction

  function automatic string entry_text(int tap, spy_entry_t entry);
    if (tap < 8) return $sformatf("%08x tag %0d last %0d", entry[31:0], entry[39:32], entry[40]);
    if (tap == 9) return $sformatf("%064x last %0d", entry[255:0], entry[264]);
    return $sformatf("%08x last %0d", entry[31:0], entry[40]);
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

  task automatic test_diag_check(); /*verilator no_inline_task*/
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
  task automatic test_diag_check_ovf(); /*verilator no_inline_task*/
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

  task automatic test_diag_check_refuse(); /*verilator no_inline_task*/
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
  task automatic test_diag_check_flush(); /*verilator no_inline_task*/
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

    // Refused during the copy walk, then nothing is enabled until loaded again
    write_check_words(words);
    check_start_in_walk("after the port reset");
    check_walk(reset_release_cycle, "after the port reset");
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
  task automatic test_diag_check_flush_early(); /*verilator no_inline_task*/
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
      if (delay > 0) check_walk(reset_release_cycle, $sformatf("one-cycle reset %0d cycles behind the start", delay - 1));
      write_check_words(words);
      void'(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h1FF));
      clocks(delay);
      port_reset(1);

      // The start write may land before the reset, which clears it, or after it, inside the copy
      // walk, which refuses it
      wait_status_idle();
      reg_read(`TAK_R_CHECK_STATUS, status);
      if (status != 32'h0 && status != 32'h4_0000)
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
  int         tap_start[SPY_TAPS];
  int         tap_stop[SPY_TAPS];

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

    tap_start[tap] = -1;
    tap_stop[tap] = -1;
    while (accepted < record_entry[tap].size() && record_cycle[tap][accepted] <= freeze_cycle) accepted++;
    if (tap == freeze_tap) accepted = freeze_index + 1;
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
    if (tap == freeze_tap && count > 0 && tap_entries[tap][count - 1] != record_entry[tap][freeze_index])
      sb.error($sformatf("spy tap %0d: the last entry is not the end-event word that froze the spy", tap));

    // Newest of the last kept events with the failing tag
    for (int i = base; i < base + popped; i++)
      if (record_begins(tap, i, base)) begin
        begins.push_back(i);
        if (begins.size() > SPY_KEPT_EVENTS) void'(begins.pop_front());
      end
    foreach (begins[b]) if (record_name(tap, begins[b]) == freeze_tag) start = begins[b];
    tap_start[tap] = start;

    if (!status[0] || status[15:8] != freeze_tag)
      sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, expected frozen with tag %0d", tap, status, freeze_tag));
    if (start < 0) begin
      if (!status[2]) sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, the failing tag is not kept", tap, status));
      $display("spy tap %0d: %0d entries, no event with the failing tag", tap, count);
    end else begin
      // The start entry itself goes only with the write one depth after it.
      // A layer cut by the timeout or left ahead ends without its tlast.
      bit overwritten = (base + popped - start) > SPY_DEPTH;
      bit [12:0] cut = (13'h1 << `TAK_F_TIMEOUT) | (13'h1 << `TAK_F_TAG_AHEAD);
      int stop = start + 1;
      int length;
      while (stop < base + popped && !record_begins(tap, stop, base)) stop++;
      length = stop - start - 1;
      tap_stop[tap] = stop;
      if (tap < 8 && stop >= base + popped && !entry_last(tap, record_entry[tap][stop - 1]) && freeze_tap == 9 &&
          (record_entry[9][freeze_index][16 +: 13] & cut) == 0)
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

  // The failing event read from a tap at the start that SPY_STATUS gives,
  // against the words the record puts in it
  task automatic spy_check_failing(int tap, int sent_words);
    bit [31:0] control = tap_control[tap];
    bit [31:0] status = tap_status[tap];
    int first = control[9] ? int'(control[31:16]) : 0;
    int offset = (int'(status[31:16]) - first + SPY_DEPTH) % SPY_DEPTH;
    int length;
    if (status[2:1] != 2'b00 || tap_start[tap] < 0) begin
      sb.error($sformatf("spy tap %0d: SPY_STATUS %08x, the failing event cannot be read", tap, status));
      return;
    end
    length = tap_stop[tap] - tap_start[tap];
    if (sent_words >= 0 && length != sent_words)
      sb.error($sformatf("spy tap %0d: the record has %0d words of the failing event, %0d were sent", tap, length,
                         sent_words));
    for (int i = 0; i < length; i++) begin
      if (offset + i >= tap_entries[tap].size()) begin
        sb.error($sformatf("spy tap %0d: the failing event runs past the newest entry", tap));
        return;
      end
      if (tap_entries[tap][offset + i] != record_entry[tap][tap_start[tap] + i]) begin
        sb.error($sformatf("spy tap %0d: word %0d of the failing event is %s, sent %s", tap, i,
                           entry_text(tap, tap_entries[tap][offset + i]),
                           entry_text(tap, record_entry[tap][tap_start[tap] + i])));
        return;
      end
    end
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
  task automatic test_diag_spy_parity(); /*verilator no_inline_task*/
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
  task automatic test_diag_spy_timeout(); /*verilator no_inline_task*/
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
  task automatic test_diag_spy_fitsat(); /*verilator no_inline_task*/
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
  task automatic test_diag_spy_hitcap(); /*verilator no_inline_task*/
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

  task automatic test_diag_spy_reset(); /*verilator no_inline_task*/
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
  task automatic test_diag_spy_flushed(); /*verilator no_inline_task*/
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

  task automatic test_diag_strobe(); /*verilator no_inline_task*/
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
  task automatic test_diag_load_run(); /*verilator no_inline_task*/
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


  // ------------------------------------------------------------------
  // Tag faults, stops and requests that meet
  // ------------------------------------------------------------------
  bit [255:0] end_log[$];

  always @(posedge clk)
    if (rst_n && m_track_tvalid && track_ready && m_track_tlast && m_track_tdata[255])
      end_log.push_back(m_track_tdata);

  function automatic int event_words(tak_event ev);
    int total = 0;
    for (int l = 0; l < 8; l++) total += ev.hits[l].size() + 1;
    return total;
  endfunction

  // The input end-event word of the event just queued on this layer is lost
  function automatic void lose_tlast(int layer);
    hit_item_t item;
    if (hit_queue[layer].size() == 0 || !hit_queue[layer][$].last) begin
      sb.error($sformatf("layer %0d: no tlast queued to lose", layer));
      return;
    end
    item = hit_queue[layer].pop_back();
  endfunction

  function automatic void pick_layers(output int layers[8]);
    int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    order.shuffle();
    foreach (layers[i]) layers[i] = order[i];
  endfunction

  // End-event word of an event after the log mark, by tag
  function automatic bit find_end(int mark, bit [7:0] tag, output bit [255:0] word);
    for (int i = mark; i < end_log.size(); i++)
      if (end_log[i][`TAK_EE_TAG] == tag) begin
        word = end_log[i];
        return 1;
      end
    return 0;
  endfunction

  function automatic void expect_end(int mark, bit [7:0] tag, bit [12:0] flags, bit [12:0] mask, int dropped,
                                     string name);
    bit [255:0] word;
    if (!find_end(mark, tag, word)) begin
      sb.error($sformatf("%s: no end-event word of tag %0d", name, tag));
      return;
    end
    if ((word[16 +: 13] & mask) != (flags & mask))
      sb.error($sformatf("%s: event %0d has flags %04x, expected %04x under mask %04x", name, tag, word[16 +: 13],
                         flags, mask));
    if (dropped >= 0 && int'(word[80 +: 16]) != dropped)
      sb.error($sformatf("%s: event %0d has DROPPED %0d, expected %0d", name, tag, word[80 +: 16], dropped));
  endfunction

  // The failing event carries a bad-tag word first and loses its tlast on
  // one layer, so that layer is ahead once the next event's words come. A
  // behind word opens the event on a second layer and a bad-tag word sits
  // inside it on a third. Every tap must give the failing event from the
  // start that SPY_STATUS reports.
  task automatic test_diag_spy_tagfault(); /*verilator no_inline_task*/
    tak_event ev;
    bit [7:0] tag;
    int layers[8];
    int failing;
    int behind;
    int middle;
    int sent[8];
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_TAG_BAD);
    random_events(10, 5, 0, 40);
    wait_drained(50);

    pick_layers(layers);
    failing = layers[0];
    behind = layers[1];
    middle = layers[2];
    tag = next_tag;
    ev = gen.random_event(tag, 4, shadow1[15:0]);
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 3) gen.add_noise(ev, l);
    ev.odd_index[failing] = 0;
    ev.odd_tag[failing] = tag + 8'd64;
    ev.stale_count[behind] = 1;
    ev.stale_tag[behind] = tag - 8'd3;
    ev.odd_index[middle] = 1;
    ev.odd_tag[middle] = tag + 8'd100;
    rename_word(failing, tag + 8'd64, tag);
    rename_word(behind, tag - 8'd3, tag);
    rename_word(middle, tag + 8'd100, tag);
    for (int l = 0; l < 8; l++) sent[l] = ev.hits[l].size() + 1;
    sent[failing]--;
    sent[behind]++;
    $display("tag faults in event %0d: bad tag first and no tlast on layer %0d, behind word first on layer %0d, bad tag inside on layer %0d",
             tag, failing, behind, middle);
    send_next(ev);
    lose_tlast(failing);
    send_next(gen.random_event(next_tag, 4, shadow1[15:0]));
    random_events(4, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    expect_outside_flags();
    if (freeze_seen && freeze_tag != tag) sb.error($sformatf("event %0d froze the spy, expected %0d", freeze_tag, tag));
    if (freeze_seen && record_entry[9][freeze_index][16 +: 4] != 4'b1110)
      sb.error($sformatf("failing end-event word flags %04x, expected TAG_AHEAD, TAG_BAD and TAG_BEHIND without PARITY",
                         record_entry[9][freeze_index][16 +: 13]));
    spy_check_all();
    for (int tap = 0; tap < CHAIN_TAP; tap++) spy_check_failing(tap, tap < 8 ? sent[tap] : -1);
    random_events(3, 5, 0, 40);
    wait_drained(50);
    spy_check_unchanged("after more traffic");
    spy_release();
    random_events(4, 5, 0, 40);
  endtask

  // One event whose tlast never arrives on a layer, then run clear. The
  // other layers leave push mode at their tlast, the timeout closes the
  // layer and the event ends.
  task automatic stop_with_lost_tlast(int layer, output bit [7:0] tag);
    tak_event ev;
    tag = next_tag;
    reg_write(`TAK_R_TIMEOUT, 200);
    ev = gen.random_event(tag, 4, shadow1[15:0]);
    while (ev.hits[layer].size() < 2) gen.add_noise(ev, layer);
    send_next(ev);
    lose_tlast(layer);
    for (int l = 0; l < 8; l++) if (l != layer) while (!tag_ended[l][tag]) @(posedge clk);
    while (tag_words[layer][tag] < ev.hits[layer].size()) @(posedge clk);
    set_run(0);
    tak_model_timeout_layer(layer);
    wait_drained(50);
    reg_write(`TAK_R_TIMEOUT, 8000);
  endtask

  // Review row 23. Without a flush the layer stays in push mode, so E is
  // kept and traffic that resumes 127 tags on is dropped in event S+1,
  // first as bad tags and then as behind, until the tags come round 130
  // events later. With a flush E is forgotten and the same restart runs.
  task automatic test_diag_stop_lost_tlast(); /*verilator no_inline_task*/
    tak_event ev;
    bit [7:0] stop;
    bit [7:0] resume;
    int layer;
    int words = 0;
    int mark;
    bit [12:0] tag_flags = 13'h9E;
    max_cycles = 2000000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 5, 0, 20);
    wait_drained(50);

    // Restart without a flush
    layer = urange(0, 7);
    mark = end_log.size();
    stop_with_lost_tlast(layer, stop);
    expect_end(mark, stop, 13'h1 << `TAK_F_TIMEOUT, 13'h1 << `TAK_F_TIMEOUT, -1, "stop without its tlast");
    expect_reg(`TAK_R_STATUS, {stop + 8'd1, 23'h0, 1'b1}, 32'hFF00_0001, "STATUS after the stop, E kept");
    set_run(1);
    resume = stop + 8'd127;
    next_tag = resume;
    mark = end_log.size();
    for (int i = 0; i < 130; i++) begin
      ev = gen.random_event(next_tag, 2, shadow1[15:0]);
      words += event_words(ev);
      send_next(ev);
      while (queued_words() > 300) @(posedge clk);
    end
    if (next_tag != stop + 8'd1) sb.error($sformatf("the tags came round at %0d, not at %0d", next_tag, stop + 8'd1));
    random_events(4, 5, 0, 20);
    wait_drained(50);
    $display("stop at %0d on layer %0d, resumed at %0d without a flush: %0d words dropped", stop, layer, resume, words);
    expect_end(mark, stop + 8'd1, 13'h1 << `TAK_F_TAG_BAD | 13'h1 << `TAK_F_TAG_BEHIND, tag_flags, words,
               "first event after the restart without a flush");
    for (int k = 2; k <= 4; k++)
      expect_end(mark, stop + 8'(k), 13'h0, tag_flags, 0, "event after the tags came round");
    if (end_log.size() != mark + 4)
      sb.error($sformatf("%0d end-event words after the restart without a flush, expected 4", end_log.size() - mark));

    // Restart after a flush. The port still counts the layer inside the
    // lost event, so it drops that layer's words of the first event while
    // it joins (JOIN_DROP). The layer's words go first, so that the count
    // lands in that event, and the next event's words wait for the rest.
    layer = urange(0, 7);
    mark = end_log.size();
    stop_with_lost_tlast(layer, stop);
    expect_end(mark, stop, 13'h1 << `TAK_F_TIMEOUT, 13'h1 << `TAK_F_TIMEOUT, -1, "second stop without its tlast");
    expect_reg(`TAK_R_STATUS, {stop + 8'd1, 23'h0, 1'b1}, 32'hFF00_0001, "STATUS after the second stop, E kept");
    flush_exact = 1;
    reg_write(`TAK_R_CTRL, 32'h2);
    flush_exact = 0;
    wait_flush_done();
    expect_reg(`TAK_R_STATUS, 32'h1, 32'hFF00_0001, "STATUS after the flush, E forgotten");
    set_run(1);
    resume = stop + 8'd77;
    next_tag = resume;
    mark = end_log.size();
    ev = gen.random_event(resume, 4, shadow1[15:0]);
    clear_tag(resume);
    ev.skip = '{default: 1'b1};
    ev.skip[layer] = 1'b0;
    send(ev);
    while (!tag_ended[layer][resume]) @(posedge clk);
    clocks(20);
    ev.skip = '{default: 1'b0};
    ev.skip[layer] = 1'b1;
    send(ev);
    next_tag = resume + 8'd1;
    wait_sent();
    random_events(5, 5, 0, 20);
    wait_drained(50);
    $display("stop at %0d on layer %0d, resumed at %0d after a flush", stop, layer, resume);
    expect_end(mark, resume, 13'h1 << `TAK_F_JOIN_DROP | 13'h1 << `TAK_F_TAG_AHEAD, tag_flags,
               ev.hits[layer].size() + 1, "first event after the flush");
    for (int k = 1; k < 6; k++)
      expect_end(mark, resume + 8'(k), 13'h0, tag_flags, 0, "event after the flush");
    if (end_log.size() != mark + 6)
      sb.error($sformatf("%0d end-event words after the restart with a flush, expected 6", end_log.size() - mark));
  endtask

  // Review row 17. An untagged commit is taken by an event that a flush
  // discards before any of its words leaves, because the event ahead of it
  // holds m_track. COMMIT[31:24] names the discarded event, the set
  // survives the flush, and the first end-event word with the new
  // generation belongs to the first event after the flush. The monitor is
  // off, so that no word of the discarded event leaves on m_mon either.
  task automatic test_diag_commit_flush(); /*verilator no_inline_task*/
    bit [31:0] m0 = mode0(5, 8'h0, 1, 1, 1, 0, 12, 3);
    bit [31:0] m1 = mode1(16'h5555, 256);
    bit [31:0] value;
    bit [7:0] held;
    bit [7:0] taker;
    bit [7:0] after;
    bit [7:0] generation;
    bit [255:0] word;
    longint start;
    int mark;
    max_cycles = 1000000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 0, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 5, 0, 20);
    wait_drained(50);
    reg_read(`TAK_R_STATUS, value);
    generation = value[23:16] + 8'd1;
    mark = end_log.size();

    // The event ahead holds m_track
    track_hold = 1;
    held = next_tag;
    send_next(gen.random_event(held, 5, shadow1[15:0]));
    start = cycle;
    while (!m_track_tvalid && cycle < start + 5000) @(posedge clk);
    if (!m_track_tvalid) sb.error($sformatf("event %0d put no word on m_track", held));
    clocks(50);

    // The commit, then the event that takes it
    commit(m0, m1, 0, 0);
    expect_reg(`TAK_R_STATUS, {8'h0, generation, 16'h2}, 32'h00FF_0002, "STATUS with the commit pending");
    taker = next_tag;
    send_next(gen.random_event(taker, 5, shadow1[15:0]));
    wait_sent();
    start = cycle;
    do reg_read(`TAK_R_COMMIT, value); while (!value[10] && cycle < start + 5000);
    if (!value[10]) sb.error($sformatf("COMMIT %08x: the commit was not taken by event %0d", value, taker));
    else if (value[31:24] != taker)
      sb.error($sformatf("COMMIT %08x: taken by event %0d, expected %0d, the first event started after the write",
                         value, value[31:24], taker));
    clocks(100);

    // Flush with m_track held, then let it go
    fork
      begin
        flush_exact = 1;
        reg_write(`TAK_R_CTRL, 32'h3);
        flush_exact = 0;
      end
      begin
        clocks(60);
        track_hold = 0;
      end
    join
    wait_flush_done();
    if (tak_model_commit_seen(int'(generation), int'(taker))) begin
      sb.commits[sb.commits.size() - 1].taken = 1;
      sb.commits[sb.commits.size() - 1].taken_tag = taker;
      sb.set_index = sb.commits.size();
    end else sb.error($sformatf("the model holds no commit of generation %0d", generation));
    expect_reg(`TAK_R_ACT_MODE0, m0, 32'hFFFF_FFFF, "ACT_MODE0 after the flush");
    expect_reg(`TAK_R_ACT_MODE1, m1, 32'hFFFF_FFFF, "ACT_MODE1 after the flush");
    expect_reg(`TAK_R_STATUS, {16'h0, generation, 8'h0}, 32'h0000_FF02, "STATUS after the flush");
    expect_reg(`TAK_R_COMMIT, {taker, 13'h0, 1'b1, 10'h0}, 32'hFF00_0600, "COMMIT after the flush");

    after = next_tag;
    random_events(3, 5, 0, 20);
    wait_drained(50);
    if (find_end(mark, taker, word)) sb.error($sformatf("the discarded event %0d sent an end-event word", taker));
    if (!find_end(mark, held, word)) sb.error($sformatf("no end-event word closes event %0d", held));
    else if (word[`TAK_EE_GEN] == generation) sb.error($sformatf("event %0d, started before the commit, carries its generation", held));
    for (int i = mark; i < end_log.size(); i++)
      if (end_log[i][`TAK_EE_GEN] == generation) begin
        if (end_log[i][`TAK_EE_TAG] != after)
          sb.error($sformatf("first end-event word with generation %0d has tag %0d, expected %0d", generation,
                             end_log[i][`TAK_EE_TAG], after));
        break;
      end
    if (!find_end(mark, after, word) || word[`TAK_EE_GEN] != generation)
      sb.error($sformatf("event %0d after the flush does not run with generation %0d", after, generation));
  endtask

  // Review row 18. A check fires 257 patterns at the front of the bank, so
  // the 257th address is the only one that can find the result FIFO full.
  // One CHECK_RESULT read lands a chosen number of cycles after the start.
  // The cycle T in which the 257th address comes is found from fired counts
  // read at the same offsets, taken as the count before that cycle's
  // address, as for the counters. A read in cycle T must not make room.
  localparam int OVF_FIRED = 257;

  task automatic check_start_and_read(bit [11:0] address, int delay, output bit [31:0] value, output int offset);
    int start_id;
    int id;
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    start_id = axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101);
    axi_wait(start_id);
    clocks(delay);
    id = axi_submit(0, address, 0);
    axi_wait(id);
    value = axi_result[id];
    offset = int'(axi_accept_cycle[id] - axi_accept_cycle[start_id]);
  endtask

  task automatic test_diag_check_ovf_read(); /*verilator no_inline_task*/
    bit [17:0] words[8];
    bit [31:0] value;
    bit [31:0] status;
    int fired;
    int offset;
    int base;
    int count_at[int];
    int arrival = -1;
    int delay;
    bit hit_arrival = 0;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < BANK_PATTERNS; a++) begin
      tables.pattern[a] = tables.random_pattern(30);
      tables.pattern[a][15:0] = a < OVF_FIRED ? 16'h4321 : 16'h1000 + 16'(a);
    end
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 40);
    stop_for_check();
    words = '{default: 18'h0};
    words[0] = 18'h4321;
    write_check_words(words);
    fired = tak_model_check(packed_check_words(), 1);
    if (fired != OVF_FIRED) sb.error($sformatf("model fires %0d patterns, the test needs %0d", fired, OVF_FIRED));

    // Fired counts along the check, coarse then cycle by cycle
    check_start_and_read(`TAK_R_CHECK_STATUS, 0, value, base);
    wait_check_idle(status);
    for (delay = 0; delay < 2000; delay += 16) begin
      check_start_and_read(`TAK_R_CHECK_STATUS, delay, value, offset);
      wait_check_idle(status);
      if (int'(value[12:0]) >= OVF_FIRED - 1) break;
    end
    for (int d = delay - 18; d <= delay + 4; d++) begin
      if (d < 0) continue;
      check_start_and_read(`TAK_R_CHECK_STATUS, d, value, offset);
      count_at[offset] = int'(value[12:0]);
      wait_check_idle(status);
    end
    foreach (count_at[r])
      if (count_at[r] == OVF_FIRED - 1 && count_at.exists(r + 1) && count_at[r + 1] == OVF_FIRED) arrival = r;
    if (arrival < 0) begin
      sb.error("the cycle of the 257th address was not found from the fired counts");
      foreach (count_at[r]) $display("  offset %0d: fired %0d", r, count_at[r]);
      return;
    end
    $display("check: the 257th address comes %0d cycles after the start write", arrival);

    // One CHECK_RESULT read around that cycle
    for (int r = arrival - 2; r <= arrival + 2; r++) begin
      bit overflow_expected;
      int stored;
      if (r - base < 0) continue;
      check_start_and_read(`TAK_R_CHECK_RESULT, r - base, value, offset);
      if (offset == arrival) hit_arrival = 1;
      wait_check_idle(status);
      overflow_expected = offset >= arrival;
      stored = overflow_expected ? 255 : 256;
      if (value != (32'h8000_0000 | 32'(tak_model_check_address(0))))
        sb.error($sformatf("CHECK_RESULT read at offset %0d gives %08x, expected the first address %0d", offset, value,
                           tak_model_check_address(0)));
      if (status[18:16] != 3'b010 || int'(status[12:0]) != OVF_FIRED)
        sb.error($sformatf("CHECK_STATUS %08x after a read at offset %0d, expected done with %0d fired", status, offset,
                           OVF_FIRED));
      reg_read(`TAK_R_STICKY, value);
      if (value[`TAK_F_CHECK_OVF] != overflow_expected)
        sb.error($sformatf("read at offset %0d, the 257th address at %0d: CHECK_OVF %0d, expected %0d", offset, arrival,
                           value[`TAK_F_CHECK_OVF], overflow_expected));
      read_check_results(OVF_FIRED, 1, stored + 1, $sformatf("read at offset %0d", offset));
      $display("check: read at offset %0d, CHECK_OVF %0d", offset, value[`TAK_F_CHECK_OVF]);
    end
    if (!hit_arrival) sb.error($sformatf("no CHECK_RESULT read landed at offset %0d", arrival));
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    set_run_quiet(1);
    random_events(3, 4, 0, 40);
  endtask

  // Review row 19. A one-pattern packet, then a check start presented
  // together with a STATUS read a few cycles after the tlast. When both are
  // taken in one cycle and STATUS shows idle, the start must be accepted
  // and the check must find the pattern just written.
  task automatic test_diag_check_after_load(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    bit [17:0] words[8];
    bit [31:0] status;
    bit [31:0] check_status;
    int same_cycle = 0;
    int busy_seen = 0;
    int accepted = 0;
    max_cycles = 2000000;
    check_tables();
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 40);
    stop_for_check();

    for (int round = 0; round < 24; round++) begin
      int address = urange(0, BANK_PATTERNS - 1);
      int delay = round % 8;
      int id;
      int fired;
      bit [143:0] pattern = tables.random_pattern(0);
      for (int l = 0; l < 8; l++) words[l] = {2'b00, pattern[18 * l +: 16]};
      write_check_words(words);
      reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
      beats.delete();
      tables.header(beats, 0, address, 1);
      tables.data_beat(beats, pattern[63:0], 0);
      tables.data_beat(beats, pattern[127:64], 0);
      tables.data_beat(beats, {48'h0, pattern[143:128]}, 1);
      tables.pattern[address] = pattern;
      load(beats);
      clocks(delay);
      id = axi_submit_pair(`TAK_R_CHECK_CTRL, 32'h1FF, `TAK_R_STATUS);
      fired = tak_model_check(packed_check_words(), 32'hFF);
      axi_wait(id);
      status = axi_result[id];
      wait_check_idle(check_status);
      if (axi_accept_cycle[id] == axi_read_accept_cycle[id]) begin
        same_cycle++;
        if (!status[0]) busy_seen++;
        if (status[0] && check_status[18])
          sb.error($sformatf("round %0d: STATUS %08x shows idle in the cycle of the start, which is refused", round,
                             status));
      end
      if (!check_status[18]) begin
        accepted++;
        if (check_status[17:16] != 2'b10 || int'(check_status[12:0]) != fired)
          sb.error($sformatf("round %0d: CHECK_STATUS %08x, expected done with %0d fired", round, check_status, fired));
        else if (fired == 0) sb.error($sformatf("round %0d: the model does not find pattern %0d", round, address));
        read_check_results(fired, 0, fired < 256 ? fired : 256, $sformatf("check after a load, round %0d", round));
      end
      $display("round %0d: start %0d cycles after the packet, STATUS %08x, CHECK_STATUS %08x%0s", round, delay,
               status, check_status, axi_accept_cycle[id] == axi_read_accept_cycle[id] ? "" : ", taken apart");
    end
    $display("check after load: %0d of 24 starts taken with the STATUS read, %0d of them saw the bank busy, %0d accepted",
             same_cycle, busy_seen, accepted);
    if (same_cycle == 0) sb.error("no start was taken in the cycle of its STATUS read, so the case was not exercised");
    if (accepted == 0) sb.error("every start right after a packet was refused");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    set_run_quiet(1);
    random_events(4, 4, 0, 40);
  endtask

  // Review row 20. Every word of one layer arrives after the timeout has
  // closed it, and run is cleared before they come. The layer pushes them up
  // to the tlast of the stop tag, and they must not start an event: the
  // datapath goes idle, E is forgotten, a load and a check are taken, and
  // the words are counted in the next event started.
  task automatic test_diag_stop_late(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    tak_event ev;
    bit [7:0] stop;
    bit [31:0] status;
    bit [17:0] words[8];
    int layer;
    int fired;
    int late_words;
    int mark;
    longint start;
    max_cycles = 2000000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 5, 0, 20);
    wait_drained(50);

    reg_write(`TAK_R_TIMEOUT, 200);
    layer = urange(0, 7);
    stop = next_tag;
    ev = gen.random_event(stop, 4, shadow1[15:0]);
    while (ev.hits[layer].size() < 2) gen.add_noise(ev, layer);
    ev.start_gap[layer] = 1500;
    late_words = ev.hits[layer].size() + 1;
    mark = end_log.size();
    send_next(ev);
    for (int l = 0; l < 8; l++) if (l != layer) while (!tag_ended[l][stop]) @(posedge clk);
    set_run(0);
    tak_model_timeout_layer(layer);
    wait_sent();
    clocks(100);
    expect_end(mark, stop, 13'h1 << `TAK_F_TIMEOUT, 13'h1 << `TAK_F_TIMEOUT, -1, "event closed by the timeout");
    if (tag_words[layer][stop] != late_words)
      sb.error($sformatf("layer %0d: %0d late words taken, %0d sent", layer, tag_words[layer][stop], late_words));

    // Idle, E forgotten, a load and a check taken
    expect_reg(`TAK_R_STATUS, 32'h1, 32'hFF00_001D, "STATUS after the late words");
    tables.pack_sectors(beats, 0, 16);
    foreach (beats[i]) load_queue.push_back(beats[i]);
    start = cycle;
    while ((load_queue.size() > 0 || load_valid) && cycle < start + 3000) @(posedge clk);
    if (load_queue.size() > 0 || load_valid) sb.error("s_load takes no beat after the late words");
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    check_words_of(urange(0, PATTERNS - 1), words);
    write_check_words(words);
    check_run(8'hFF, "after the late words", fired);
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // Traffic resumes at the next tag, whose event counts the late words
    reg_write(`TAK_R_TIMEOUT, 8000);
    set_run(1);
    random_events(4, 5, 0, 20);
    wait_drained(50);
    expect_end(mark, stop + 8'd1, 13'h0, 13'h9E, late_words, "event after the stop");
  endtask

  // Review row 21. A SPY_DATA read meets a SPY_ADDR or SPY_CTRL write. The
  // write takes effect in the cycle its response is raised, and the read
  // takes the address and tap of the cycle after it is accepted, so a read
  // accepted in the cycle before the response or later returns the word at
  // the new address or tap, and an earlier one the old word. The read is
  // presented with the write, or held back for a few cycles after the write
  // is taken. The words come from the buffers read before, which the spy
  // checks have matched to the record.
  longint response_cycle;

  always @(posedge clk) if (rst_n && s_axil_bvalid) response_cycle = cycle;

  function automatic bit [31:0] spy_word(int tap, int position, int index);
    int first = tap_control[tap][9] ? int'(tap_control[tap][31:16]) : 0;
    int entry = (position - first + SPY_DEPTH) % SPY_DEPTH;
    if (index >= entry_words(tap) || entry >= tap_entries[tap].size()) return 32'h0;
    return tap_entries[tap][entry][32 * index +: 32];
  endfunction

  function automatic int spy_position(int tap);
    int first = tap_control[tap][9] ? int'(tap_control[tap][31:16]) : 0;
    return (first + urange(0, tap_entries[tap].size() - 1)) % SPY_DEPTH;
  endfunction

  // The master raises arvalid with the write. A lag of 0 or more holds it
  // low until that many cycles after the write is taken. The master's own
  // arvalid is forced, so that it counts the read only once the slave sees
  // it, and it is forced low again after the handshake because a released
  // variable keeps the forced value.
  task automatic spy_write_and_read(bit [11:0] address, bit [31:0] data, int lag, output bit [31:0] value,
                                    output longint write_cycle, output longint read_cycle, output longint response);
    write_and_read(address, data, `TAK_R_SPY_DATA, lag, value, write_cycle, read_cycle, response);
  endtask

  task automatic write_and_read(bit [11:0] address, bit [31:0] data, bit [11:0] read_address, int lag,
                                output bit [31:0] value, output longint write_cycle, output longint read_cycle,
                                output longint response);
    int id;
    while (axi_queue.size() > 0 || axi_state != AXI_IDLE) @(posedge clk);
    if (lag >= 0) force axi_arvalid = 1'b0;
    id = axi_submit_pair(address, data, read_address);
    if (lag >= 0) begin
      do @(negedge clk); while (!axi_accept_cycle.exists(id));
      repeat (lag) @(negedge clk);
      force axi_arvalid = 1'b1;
      do @(negedge clk); while (!axi_read_accept_cycle.exists(id));
      force axi_arvalid = 1'b0;
    end
    axi_wait(id);
    if (lag >= 0) release axi_arvalid;
    value = axi_result[id];
    write_cycle = axi_accept_cycle[id];
    read_cycle = axi_read_accept_cycle[id];
    response = response_cycle;
  endtask

  task automatic test_diag_spy_read_meet(); /*verilator no_inline_task*/
    int meets = 0;
    int early = 0;
    int judged = 0;
    max_cycles = 3000000;
    spy_bring_up();
    set_freeze_mask(32'h1 << `TAK_F_PARITY);
    random_events(8, 5, 0, 40);
    send_next(parity_event(next_tag));
    random_events(3, 5, 0, 40);
    wait_drained(50);
    wait_spy_frozen();
    spy_check_all();

    for (int round = 0; round < 48; round++) begin
      bit change_tap = round % 2;
      int lag = (round / 2) % 4 - 1;
      int old_tap = urange(0, SPY_TAPS - 1);
      int new_tap = change_tap ? (old_tap + urange(1, SPY_TAPS - 1)) % SPY_TAPS : old_tap;
      int old_position;
      int new_position;
      int old_index = urange(0, entry_words(old_tap) - 1);
      int new_index;
      bit [31:0] old_word;
      bit [31:0] new_word;
      bit [31:0] seen;
      longint write_cycle;
      longint read_cycle;
      longint response;
      if (tap_entries[old_tap].size() == 0 || tap_entries[new_tap].size() == 0) continue;
      old_position = spy_position(old_tap);
      new_position = change_tap ? old_position : spy_position(old_tap);
      new_index = change_tap ? old_index : urange(0, entry_words(old_tap) - 1);
      old_word = spy_word(old_tap, old_position, old_index);
      new_word = spy_word(new_tap, new_position, new_index);
      reg_write(`TAK_R_SPY_CTRL, old_tap);
      reg_write(`TAK_R_SPY_ADDR, {12'h0, 4'(old_index), 16'(old_position)});
      if (change_tap) spy_write_and_read(`TAK_R_SPY_CTRL, new_tap, lag, seen, write_cycle, read_cycle, response);
      else spy_write_and_read(`TAK_R_SPY_ADDR, {12'h0, 4'(new_index), 16'(new_position)}, lag, seen, write_cycle,
                              read_cycle, response);
      if (response != write_cycle + 2)
        sb.error($sformatf("round %0d: write response %0d cycles after the write was taken, expected 2", round,
                           response - write_cycle));
      if (old_word == new_word) continue;
      if (read_cycle == response) meets++;
      if (read_cycle == write_cycle) early++;
      judged++;
      if (read_cycle + 1 >= response ? seen != new_word : seen != old_word)
        sb.error($sformatf("round %0d: SPY_DATA read taken at cycle %0d, %0s write taken at %0d with its response at %0d, gives %08x, old word %08x, new word %08x",
                           round, read_cycle, change_tap ? "SPY_CTRL" : "SPY_ADDR", write_cycle, response, seen,
                           old_word, new_word));
      if (round < 8)
        $display("round %0d: read %0d cycles after the write, response %0d cycles after it, %0s word", round,
                 read_cycle - write_cycle, response - write_cycle, seen == new_word ? "new" : "old");
    end
    $display("spy read meet: %0d pairs judged, %0d reads taken with the write response, %0d with the write", judged,
             meets, early);
    if (meets == 0 || early == 0)
      sb.error("no SPY_DATA read was taken in the cycle of the write response or of the write, so the case was not exercised");
    spy_release();
    random_events(4, 5, 0, 40);
  endtask

  // Stored hits among the first count hit words of a layer, by the module
  // table as Superstrip mapping gives it
  function automatic int stored_hits(tak_event ev, int layer, int count);
    int stored = 0;
    for (int h = 0; h < count && h < ev.hits[layer].size(); h++) begin
      bit [31:0] word = ev.hits[layer][h];
      int index = layer * 256 + int'(word[23:16]);
      bit [53:0] entry = tables.module_loaded[index] ? tables.module_entry[index] : 54'h0;
      int offset = int'($signed(word[15:0])) - int'($signed(entry[`TAK_MT_ORIGIN]));
      if (!entry[`TAK_MT_VALID] || !entry[`TAK_MT_IN_SECTOR]) continue;
      if (offset < 0 || (offset >>> int'(entry[`TAK_MT_SHIFT])) >= int'(entry[`TAK_MT_COUNT])) continue;
      stored++;
    end
    return stored;
  endfunction

  function automatic int event_stored(tak_event ev, bit eight);
    int total = 0;
    for (int l = 0; l < (eight ? 8 : 6); l++) total += stored_hits(ev, l, ev.hits[l].size());
    return total;
  endfunction

  function automatic void expect_hits(int mark, bit [7:0] tag, int hits, string name);
    bit [255:0] word;
    if (find_end(mark, tag, word) && int'(word[96 +: 12]) != hits)
      sb.error($sformatf("%s: event %0d has HITS %0d, expected %0d", name, tag, word[96 +: 12], hits));
  endfunction

  // Flags of the input side: PARITY to SS_RANGE
  localparam bit [12:0] INPUT_FLAGS = 13'h1FF;

  // An eight-layer event T is cut by the timeout on layer 6 or 7 while its
  // late words are still due there, and the six-layer event T+1 ends before
  // that layer has sent anything of it. The late words of T come next, then
  // the layer's words of T+1, while no event is current (T+2 sent later) or
  // while T+2 is current, with eight or six layers. By Timeout the late
  // words are dropped and counted in T+2 without a flag, and by Active
  // layers the words of T+1 are dropped without count or flag. Eight- and
  // six-layer events follow, which must see none of it. Noise stays inside
  // usable modules, so the stored hits are the hit words taken.
  task automatic test_diag_cut_six(); /*verilator no_inline_task*/
    bit [31:0] eight_mode = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0);
    bit [31:0] six_mode = mode0(5, 8'h0, 0, 1, 1, 1, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    max_cycles = 2000000;
    if (sb.report_limit < 40) sb.report_limit = 40;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    random_tables();
    bring_up(PATTERNS, eight_mode, m1, 200);
    random_events(3, 4, 0, 20);
    wait_drained(50);

    for (int round = 0; round < 8; round++) begin
      int layer = 6 + round % 2;
      bit idle = round < 4;
      bit next_eight = (round / 2) % 2 == 0;
      bit [7:0] tag = next_tag;
      tak_event cut_event = gen.random_event(tag, 4, m1[15:0]);
      tak_event six_event = gen.random_event(tag + 8'd1, 4, m1[15:0]);
      tak_event next_event = gen.random_event(tag + 8'd2, 4, m1[15:0]);
      longint resume = cycle + 700;
      int late_words;
      int cut_hits;
      int mark = end_log.size();
      bit [7:0] first_after;

      while (cut_event.hits[layer].size() < 4) gen.add_noise(cut_event, layer);
      while (six_event.hits[layer].size() < 2) gen.add_noise(six_event, layer);
      cut_event.cut_layer = layer;
      cut_event.cut_resume = resume;
      cut_event.cut_index = round % 3 == 2 ? 0 : urange(1, cut_event.hits[layer].size() - 1);
      late_words = cut_event.hits[layer].size() - cut_event.cut_index + 1;
      cut_hits = event_stored(cut_event, 1) - stored_hits(cut_event, layer, cut_event.hits[layer].size()) +
                 stored_hits(cut_event, layer, cut_event.cut_index);
      $display("round %0d: event %0d cut on layer %0d after %0d of %0d hits, %0d late words at cycle %0d, six-layer event %0d, event %0d with %0d layers %0s",
               round, tag, layer, cut_event.cut_index, cut_event.hits[layer].size(), late_words, resume, tag + 8'd1,
               tag + 8'd2, next_eight ? 8 : 6, idle ? "after them" : "current when they come");

      commit(six_mode, m1, 1, tag + 8'd1);
      send_next(cut_event);
      send_next(six_event);
      if (idle) begin
        while (!tag_ended[layer][tag + 8'd1]) @(posedge clk);
        wait_drained(100);
      end
      if (next_eight) commit(eight_mode, m1, 1, tag + 8'd2);
      if (idle) send_next(next_event);
      else begin
        // A six-layer event holds its tlasts back, so that it is still
        // current, and its timeout not started, when the late words come
        if (!next_eight) for (int l = 0; l < 6; l++) next_event.end_gap[l] = 250;
        if (cycle > resume - 100) sb.error($sformatf("round %0d: event %0d queued too late", round, tag + 8'd2));
        send_next(next_event, resume - 60);
      end
      wait_sent();
      wait_drained(50);

      expect_end(mark, tag, 13'h1 << `TAK_F_TIMEOUT, INPUT_FLAGS, 0, "event cut on a late layer");
      expect_hits(mark, tag, cut_hits, "event cut on a late layer");
      expect_end(mark, tag + 8'd1, 13'h0, INPUT_FLAGS, 0, "six-layer event after the cut");
      expect_hits(mark, tag + 8'd1, event_stored(six_event, 0), "six-layer event after the cut");
      expect_end(mark, tag + 8'd2, 13'h0, INPUT_FLAGS, late_words, "event that counts the late words");
      expect_hits(mark, tag + 8'd2, event_stored(next_event, next_eight), "event that counts the late words");

      // A flag wrongly set would stay in STICKY and show in every later end-event word
      clear_status();

      // Eight- and six-layer events after it
      first_after = next_tag;
      if (!next_eight) commit(eight_mode, m1, 1, next_tag);
      random_events(2, 4, 0, 20);
      commit(six_mode, m1, 1, next_tag);
      random_events(2, 4, 0, 20);
      commit(eight_mode, m1, 1, next_tag);
      random_events(1, 4, 0, 20);
      wait_drained(50);
      for (bit [7:0] t = first_after; t != next_tag; t++)
        expect_end(mark, t, 13'h0, INPUT_FLAGS, 0, "event after the late words");
    end
  endtask

  // Converse of diag_check_after_load. A check start is written during or
  // right after a one-pattern packet, with a STATUS read placed in the
  // cycle before the start takes effect, whose state the start is judged
  // on. Where that read shows the datapath busy (the packet open or its
  // pattern write in the bank tree), the start must be refused and leave
  // the status, mask and results of the check before it as they were.
  // Where it shows idle, the start must run and find the new pattern.
  task automatic test_diag_check_tree_busy(); /*verilator no_inline_task*/
    load_beat_t beats[$];
    bit [17:0] words[8];
    int busy_judged = 0;
    int tree_judged = 0;
    int idle_judged = 0;
    max_cycles = 2000000;
    check_tables();
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 40);
    stop_for_check();

    for (int round = 0; round < 30; round++) begin
      int address = urange(0, BANK_PATTERNS - 1);
      int delay = round % 10;
      bit [7:0] old_mask = 8'(urange(1, 254));
      bit [143:0] pattern = tables.random_pattern(0);
      int old_fired;
      int fired;
      bit [31:0] status;
      bit [31:0] check_status;
      longint header_cycle;
      longint write_cycle;
      longint read_cycle;
      longint response;
      bit judged;

      // A finished check with its results left in the FIFO but the first
      check_words_of(urange(0, BANK_PATTERNS - 1), words);
      write_check_words(words);
      check_run_keep(old_mask, old_fired);

      for (int l = 0; l < 8; l++) words[l] = {2'b00, pattern[18 * l +: 16]};
      write_check_words(words);
      beats.delete();
      tables.header(beats, 0, address, 1);
      tables.data_beat(beats, pattern[63:0], 0);
      tables.data_beat(beats, pattern[127:64], 0);
      tables.data_beat(beats, {48'h0, pattern[143:128]}, 1);
      tables.pattern[address] = pattern;
      fork
        load(beats);
        begin
          do @(posedge clk); while (!(load_valid && s_load_tready));
          header_cycle = cycle;
          repeat (delay) @(posedge clk);
          write_and_read(`TAK_R_CHECK_CTRL, 32'h1FF, `TAK_R_STATUS, 0, status, write_cycle, read_cycle, response);
        end
      join
      wait_check_idle(check_status);
      judged = read_cycle == response - 1;
      $display("round %0d: start taken %0d cycles after the header, STATUS read %0d cycles before the response, STATUS %08x, CHECK_STATUS %08x",
               round, write_cycle - header_cycle, response - read_cycle, status, check_status);

      // STATUS[0] does not cover an open packet, which refuses a start as well
      if (judged && (!status[0] || status[3])) begin
        busy_judged++;
        if (!status[3]) tree_judged++;
        if (!check_status[18])
          sb.error($sformatf("round %0d: STATUS %08x read in the cycle before the start shows the datapath busy or a packet open, but the start was taken",
                             round, status));
      end
      if (judged && status[0] && !status[3]) begin
        idle_judged++;
        if (check_status[18])
          sb.error($sformatf("round %0d: STATUS %08x read in the cycle before the start shows idle, but the start was refused",
                             round, status));
      end

      if (check_status[18]) begin
        if (check_status[18:16] != 3'b110 || int'(check_status[12:0]) != old_fired)
          sb.error($sformatf("round %0d: CHECK_STATUS %08x after a refused start, expected done and refused with %0d fired",
                             round, check_status, old_fired));
        expect_reg(`TAK_R_CHECK_CTRL, old_mask, 32'hFFFF_FFFF, $sformatf("round %0d: CHECK_CTRL after a refused start", round));
        read_check_results(old_fired, old_fired > 0 ? 1 : 0, old_fired < 256 ? old_fired : 256,
                           $sformatf("results kept by a refused start, round %0d", round));
      end else begin
        fired = tak_model_check(packed_check_words(), 32'hFF);
        if (check_status[18:16] != 3'b010 || int'(check_status[12:0]) != fired)
          sb.error($sformatf("round %0d: CHECK_STATUS %08x, expected done with %0d fired", round, check_status, fired));
        else if (fired == 0) sb.error($sformatf("round %0d: the model does not find pattern %0d", round, address));
        expect_reg(`TAK_R_CHECK_CTRL, 32'hFF, 32'hFFFF_FFFF, $sformatf("round %0d: CHECK_CTRL after a start", round));
        read_check_results(fired, 0, fired < 256 ? fired : 256, $sformatf("check after a load, round %0d", round));
      end
    end
    $display("check with the bank tree busy: %0d starts judged busy (%0d of them with the packet closed), %0d judged idle",
             busy_judged, tree_judged, idle_judged);
    if (tree_judged == 0 || idle_judged == 0)
      sb.error("no start was judged on a busy bank tree after the packet, or none on an idle datapath, so the case was not exercised");
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    set_run_quiet(1);
    random_events(4, 4, 0, 40);
  endtask

  // ------------------------------------------------------------------
  // A register access that meets an end-event word on m_track
  // ------------------------------------------------------------------
  // An empty event whose end-event word carries UPSTREAM waits at m_track
  // behind a held sink. A register access is issued, and the sink takes
  // the word in one cycle, chosen a few cycles before or after the issue. The
  // outcome is judged from the cycles measured: the cycle the word was
  // accepted, and the cycle a read was accepted or a write took effect.
  longint end_cycle[$];

  always @(posedge clk)
    if (rst_n && m_track_tvalid && track_ready && m_track_tlast && m_track_tdata[255]) end_cycle.push_back(cycle);

  task automatic hold_upstream_event();
    tak_event ev = new(next_tag);
    ev.upstream[urange(0, 7)] = 8'(urange(1, 255));
    track_hold = 1;
    send_next(ev);
    while (!(m_track_tvalid && m_track_tdata[255])) @(posedge clk);
    clocks(4);
  endtask

  task automatic send_upstream_event();
    tak_event ev = new(next_tag);
    ev.upstream[urange(0, 7)] = 8'(urange(1, 255));
    send_next(ev);
    wait_drained(50);
  endtask

  task automatic meet_end_word(bit write, bit [11:0] address, bit [31:0] data, int release_after,
                               output bit [31:0] value, output longint access, output longint taken);
    int id;
    int mark = end_cycle.size();
    wait_axi_idle();
    @(negedge clk);
    if (release_after < 0) begin
      track_hold = 0;
      @(negedge clk);
      track_hold = 1;
      repeat (-release_after - 1) @(negedge clk);
      id = axi_submit(write, address, data);
    end else begin
      id = axi_submit(write, address, data);
      repeat (release_after) @(negedge clk);
      track_hold = 0;
      @(negedge clk);
      track_hold = 1;
    end
    axi_wait(id);
    while (end_cycle.size() == mark) @(posedge clk);
    taken = end_cycle[mark];
    access = write ? response_cycle : axi_accept_cycle[id];
    value = axi_result[id];
    track_hold = 0;
  endtask

  // Rounds whose access fell first, first + 1 and first + 2 cycles after
  // the cycle the end-event word was taken
  task automatic expect_placements(int seen[3], string name, int first);
    $display("%s: %0d accesses %0d cycles after the end-event word was taken, %0d at %0d, %0d at %0d", name,
             seen[0], first, seen[1], first + 1, seen[2], first + 2);
    if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0)
      sb.error($sformatf("%s: not every placement was reached, so the case was not fully exercised", name));
  endtask

  function automatic void count_placement(ref int seen[3], input longint access, longint taken, int first);
    if (access - taken >= first && access - taken <= first + 2) seen[access - taken - first]++;
  endfunction

  // Requests that meet: a counter read, and a STICKY read, in the cycle
  // the end-event word updates them return the value before the update.
  // A read accepted later returns the new value.
  task automatic test_diag_meet_read(); /*verilator no_inline_task*/
    int seen[3] = '{0, 0, 0};
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    for (int round = 0; round < 16; round++) begin
      bit sticky = round % 2;
      bit [11:0] address = sticky ? `TAK_R_STICKY : `TAK_R_COUNTER0;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] value;
      longint access;
      longint taken;
      clear_status();
      random_events(1, 4, 0, 0);
      wait_drained(50);
      reg_write(`TAK_R_STICKY, 32'hFFFF_FFFF);
      reg_read(address, old_value);
      new_value = sticky ? 32'h1 << `TAK_F_UPSTREAM : old_value + 1;
      hold_upstream_event();
      meet_end_word(0, address, 0, round / 2 - 2, value, access, taken);
      count_placement(seen, access, taken, -1);
      if (value != (access <= taken ? old_value : new_value))
        sb.error($sformatf("round %0d: %0s read at cycle %0d gives %08x, end-event word taken at %0d, value %08x before it and %08x after it",
                           round, sticky ? "STICKY" : "EVENTS", access, value, taken, old_value, new_value));
      wait_drained(50);
    end
    expect_placements(seen, "counter and STICKY reads", -1);
  endtask

  // Requests that meet: a counter clear that takes effect in the cycle an
  // end-event word updates the counters wins, and the update is lost. A
  // read sees the update from the cycle after the word was taken, and the
  // clear from the cycle its response is raised, so the two meet when the
  // response comes one cycle after the word.
  task automatic test_diag_meet_clear(); /*verilator no_inline_task*/
    int seen[3] = '{0, 0, 0};
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 8; round++) begin
      bit [31:0] value;
      bit [31:0] events;
      bit [31:0] upstream;
      longint access;
      longint taken;
      bit counted;
      hold_upstream_event();
      meet_end_word(1, `TAK_R_CTRL, {29'h0, 1'b1, 1'b0, tb_run}, round, value, access, taken);
      count_placement(seen, access, taken, 0);
      counted = access <= taken;
      wait_drained(50);
      reg_read(`TAK_R_COUNTER0, events);
      reg_read(12'(`TAK_R_COUNTER0 + 4 * (10 + `TAK_F_UPSTREAM)), upstream);
      if (events != 32'(counted) || upstream != 32'(counted))
        sb.error($sformatf("round %0d: counter clear at cycle %0d, end-event word taken at %0d: EVENTS %0d and FLAG_UPSTREAM %0d, expected %0d",
                           round, access, taken, events, upstream, counted));
      // The model took the clear at the handshake
      clear_status();
    end
    expect_placements(seen, "counter clears", 0);
    random_events(4, 4, 0, 20);
  endtask

  // Requests that meet: a W1C write to STICKY that takes effect in the
  // cycle the end-event word sets the same flag leaves the flag set. They
  // meet when the response comes one cycle after the word was taken, the
  // first cycle in which a read sees the flag.
  task automatic test_diag_meet_sticky(); /*verilator no_inline_task*/
    int seen[3] = '{0, 0, 0};
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    for (int round = 0; round < 8; round++) begin
      bit [31:0] value;
      bit [31:0] sticky;
      longint access;
      longint taken;
      bit kept;
      clear_status();
      send_upstream_event();
      expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_UPSTREAM, 32'hFFFF_FFFF, "STICKY after the first event");
      hold_upstream_event();
      meet_end_word(1, `TAK_R_STICKY, 32'h1 << `TAK_F_UPSTREAM, round, value, access, taken);
      count_placement(seen, access, taken, 0);
      kept = access <= taken + 1;
      wait_drained(50);
      reg_read(`TAK_R_STICKY, sticky);
      if (sticky != (32'(kept) << `TAK_F_UPSTREAM))
        sb.error($sformatf("round %0d: W1C of UPSTREAM at cycle %0d, end-event word setting it taken at %0d: STICKY %08x, expected %08x",
                           round, access, taken, sticky, 32'(kept) << `TAK_F_UPSTREAM));
    end
    clear_status();
    expect_placements(seen, "STICKY W1C writes", 0);
    random_events(4, 4, 0, 20);
  endtask

  // Requests that meet: a spy release that takes effect in the cycle a
  // freezing end-event word is accepted wins, and the buffers stay
  // recording. A release before it lets the word freeze them, a release
  // after it undoes the freeze. The word is the only m_track word after
  // the release, so tap 9 holds it exactly when frozen.
  task automatic test_diag_meet_release(); /*verilator no_inline_task*/
    int seen[3] = '{0, 0, 0};
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    wait_drained(50);
    reg_write(`TAK_R_FREEZE_MASK, 32'h1 << `TAK_F_UPSTREAM);
    for (int round = 0; round < 8; round++) begin
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] spy_status;
      bit [31:0] spy_ctrl;
      bit [7:0] tag;
      longint access;
      longint taken;
      bit frozen;
      reg_write(`TAK_R_SPY_CTRL, 32'h109);
      expect_reg(`TAK_R_SPY_STATUS, 32'h0, 32'hFFFF_FFFF, "SPY_STATUS before the round");
      tag = next_tag;
      hold_upstream_event();
      meet_end_word(1, `TAK_R_SPY_CTRL, 32'h109, round, value, access, taken);
      count_placement(seen, access, taken, -1);
      frozen = taken > access;
      clocks(8);
      reg_read(`TAK_R_STATUS, status);
      reg_read(`TAK_R_SPY_STATUS, spy_status);
      reg_read(`TAK_R_SPY_CTRL, spy_ctrl);
      if (status[5] != frozen || spy_status[0] != frozen || (frozen && spy_status[15:8] != tag) ||
          int'(spy_ctrl[31:16]) != int'(frozen))
        sb.error($sformatf("round %0d: release at cycle %0d, freezing end-event word of event %0d taken at %0d: STATUS %08x, SPY_STATUS %08x, SPY_CTRL %08x, expected %0s",
                           round, access, tag, taken, status, spy_status, spy_ctrl,
                           frozen ? "frozen with one m_track entry" : "recording with no m_track entry"));
      wait_drained(50);
    end
    expect_placements(seen, "spy releases", -1);
    reg_write(`TAK_R_FREEZE_MASK, 32'h0);
    reg_write(`TAK_R_SPY_CTRL, 32'h100);
    random_events(4, 4, 0, 20);
  endtask

  // Requests that meet: a read and a write of one register in one cycle.
  // The read returns the value before the write, and a read accepted from
  // the cycle of the write response on returns the new value.
  task automatic test_diag_meet_same_register(); /*verilator no_inline_task*/
    bit [11:0] addresses[5] = '{`TAK_R_IRQ_MASK, `TAK_R_TIMEOUT, `TAK_R_MODE1, 12'(`TAK_R_CHECK_WORD0 + 12), `TAK_R_SPY_ADDR};
    bit [31:0] writable[5] = '{32'hFFFF_FFFF, 32'h0000_FFFF, 32'h01FF_FFFF, 32'h0003_FFFF, 32'h000F_FFFF};
    int together = 0;
    int later = 0;
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 20; round++) begin
      int k = round % 5;
      int lag = round / 5 - 1;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] seen;
      longint write_cycle;
      longint read_cycle;
      longint response;
      reg_read(addresses[k], old_value);
      do begin
        new_value = $urandom & writable[k];
        if (addresses[k] == `TAK_R_TIMEOUT && new_value < 1000) new_value += 1000;
      end while (new_value == old_value);
      write_and_read(addresses[k], new_value, addresses[k], lag, seen, write_cycle, read_cycle, response);
      if (read_cycle == write_cycle) together++;
      if (read_cycle >= response) later++;
      if (seen != (read_cycle >= response ? new_value : old_value))
        sb.error($sformatf("round %0d: register %03x read at cycle %0d, write of %08x over %08x taken at %0d with its response at %0d, gives %08x",
                           round, addresses[k], read_cycle, new_value, old_value, write_cycle, response, seen));
      expect_reg(addresses[k], new_value, 32'hFFFF_FFFF, $sformatf("round %0d: register %03x after the write", round,
                                                                   addresses[k]));
    end
    $display("same register: %0d reads taken with the write, %0d from the response on", together, later);
    if (together == 0 || later == 0) sb.error("no read was taken with its write, or none after the response");
    reg_write(`TAK_R_TIMEOUT, 8000);
    random_events(4, 4, 0, 20);
  endtask

  // Requests that meet: a flush write while a flush is busy has no further
  // effect, and a COMMIT during a flush is taken as usual and stays pending
  // through it. m_track is held inside a frame, so the flush stays busy
  // until the sink takes the closing word. The second flush reaches the
  // model as a write without effect.
  // Queued words after the tlast of the event each lane is inside, and
  // every queued word of the other lanes, are never sent, so that the
  // first event after a flush is the next one queued
  function automatic void trim_lanes();
    for (int l = 0; l < 8; l++) begin
      bit mid_event = hit_valid[l] ? !hit_last[l] : lane_in_event[l];
      int keep = 0;
      if (mid_event) begin
        keep = hit_queue[l].size();
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            keep = i + 1;
            break;
          end
      end
      while (hit_queue[l].size() > keep) void'(hit_queue[l].pop_back());
    end
  endfunction

  task automatic test_diag_flush_twice(); /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] value;
    max_cycles = 400000;
    flush_exact = 1;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(2, 4, 0, 20);
    wait_drained(50);
    for (int round = 0; round < 3; round++) begin
      int track_ends = sb.flushed_track_ends;
      int mon_ends = sb.flushed_mon_ends;
      bit [31:0] m0 = mode0(round == 1 ? 5 : 6, 8'h0, round != 1, 1, 1, 1, 8 + round, 0);
      bit [7:0] generation;
      bit [7:0] first_tag;
      bit track_close;
      bit mon_close;
      int mark;
      longint start = cycle;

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

      hit_hold = 1;
      start = cycle;
      while (hit_valid.or() != 0 && cycle < start + 200) @(posedge clk);
      trim_lanes();
      reg_write(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run});
      reg_read(`TAK_R_STATUS, status);
      if (!status[2]) sb.error($sformatf("round %0d: STATUS %08x, flush not busy with m_track held inside a frame", round, status));
      partial_write(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run}, 4'hF, UNMAPPED, 32'h0);
      commit(m0, mode1(16'h0, 256), 0, 0);
      reg_read(`TAK_R_STATUS, status);
      generation = status[23:16];
      if (!status[2] || !status[1])
        sb.error($sformatf("round %0d: STATUS %08x after a second flush and a commit, expected the flush busy and the commit pending",
                           round, status));
      clocks(urange(20, 200));
      track_hold_after = 0;
      track_hold = 0;
      mon_hold = 0;
      fork
        deliver_tails();
        wait_flush_done();
      join
      if (sb.flushed_track_ends != track_ends + (track_close ? 1 : 0))
        sb.error($sformatf("round %0d: m_track gave %0d FLUSHED end-event words, expected %0d", round,
                           sb.flushed_track_ends - track_ends, track_close));
      if (sb.flushed_mon_ends != mon_ends + (mon_close ? 1 : 0))
        sb.error($sformatf("round %0d: m_mon gave %0d flushed end words, expected %0d", round,
                           sb.flushed_mon_ends - mon_ends, mon_close));
      expect_reg(`TAK_R_STATUS, {8'h0, generation, 8'h0, 8'h2}, 32'h00FF_0006, $sformatf("round %0d: STATUS after the flush", round));

      // The first event after the flush takes the commit
      first_tag = next_tag;
      mark = end_log.size();
      random_events(4, 5, 0, 40);
      wait_drained(50);
      reg_read(`TAK_R_COMMIT, value);
      if (!value[10] || value[31:24] != first_tag)
        sb.error($sformatf("round %0d: COMMIT %08x, expected the commit taken by event %0d", round, value, first_tag));
      begin
        bit [255:0] word;
        if (!find_end(mark, first_tag, word)) sb.error($sformatf("round %0d: no end-event word of event %0d", round, first_tag));
        else if (word[`TAK_EE_GEN] != generation)
          sb.error($sformatf("round %0d: event %0d has generation %0d, expected %0d", round, first_tag, word[`TAK_EE_GEN],
                             generation));
      end
      clear_status();
    end
    flush_exact = 0;
  endtask

  // Requests that meet: a flush during a load leaves the load alone, and
  // s_load_tready is low while the flush is busy. Here s_hit_tready is low
  // only while the flush is busy, so it marks the busy cycles. Each round
  // loads a new bank, which the events after it must match.
  bit flush_load_watch = 0;
  int flush_load_busy = 0;

  always @(posedge clk)
    if (flush_load_watch && rst_n && s_hit_tready == 8'h0) begin
      flush_load_busy++;
      if (s_load_tready) sb.error($sformatf("cycle %0d: s_load tready while the flush is busy", cycle));
    end

  task automatic test_diag_flush_load(); /*verilator no_inline_task*/
    int mid_load = 0;
    max_cycles = 600000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    for (int round = 0; round < 4; round++) begin
      load_beat_t beats[$];
      int busy_before = flush_load_busy;
      bit loading;
      wait_drained(50);
      set_run_quiet(0);
      wait_status_idle();
      tables.random_bank(PATTERNS, 5, 30, 25);
      tables.pack_patterns(beats, 0, PATTERNS);
      fork
        load(beats);
        begin
          clocks(urange(5, 3 * PATTERNS));
          flush_load_watch = 1;
          reg_write(`TAK_R_CTRL, 32'h2);
          loading = load_queue.size() > 0;
          wait_flush_done();
          clocks(2);
          flush_load_watch = 0;
        end
      join
      if (loading) mid_load++;
      $display("round %0d: flush %0s the load, %0d busy cycles", round, loading ? "inside" : "after",
               flush_load_busy - busy_before);
      if (flush_load_busy == busy_before) sb.error($sformatf("round %0d: s_hit tready never low for the flush", round));
      set_run_quiet(1);
      random_events(6, 6, 0, 20);
    end
    if (mid_load == 0) sb.error("no flush came inside a load, so the case was not exercised");
  endtask

  // Requests that meet: check words and the mask written while a check is
  // busy are stored, and the running check keeps the values of its start.
  // CHECK_RESULT reads while it is busy return the oldest address stored
  // so far, or 0. The check fires 300 patterns, and the reads come early,
  // before the FIFO can fill, so the addresses after them stay countable.
  task automatic test_diag_check_write_busy(); /*verilator no_inline_task*/
    bit [17:0] words[8];
    bit [17:0] later_words[8];
    bit [31:0] status;
    int fired;
    int popped = 0;
    int zeros = 0;
    max_cycles = 2000000;
    check_tables();
    for (int a = 0; a < 300; a++) tables.pattern[a][15:0] = 16'h2222;
    bring_up(NUM_BANKS * BANK_PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 40);
    stop_for_check();

    for (int round = 0; round < 3; round++) begin
      bit [7:0] later_mask = 8'(urange(2, 254));
      int stored;
      words = '{default: 18'h0};
      words[0] = {2'(round), 16'h2222};
      write_check_words(words);
      fired = tak_model_check(packed_check_words(), 1);
      axi_wait(axi_submit(1, `TAK_R_CHECK_CTRL, 32'h101));

      // New words and mask while busy, then early reads
      foreach (later_words[k]) later_words[k] = 18'($urandom);
      write_check_words(later_words);
      reg_write(`TAK_R_CHECK_CTRL, {24'h0, later_mask});
      popped = 0;
      zeros = 0;
      for (int r = 0; r < 6; r++) begin
        bit [31:0] value;
        reg_read(`TAK_R_CHECK_RESULT, value);
        if (value == 32'h0) zeros++;
        else if (value == (32'h8000_0000 | 32'(tak_model_check_address(popped)))) popped++;
        else sb.error($sformatf("round %0d: CHECK_RESULT read while busy gives %08x, expected 0 or address %0d", round,
                                value, tak_model_check_address(popped)));
      end
      reg_read(`TAK_R_CHECK_STATUS, status);
      if (!status[16])
        sb.error($sformatf("round %0d: CHECK_STATUS %08x, the check ended before the writes and reads were done", round,
                           status));
      if (popped == 0) sb.error($sformatf("round %0d: no CHECK_RESULT read while busy returned an address", round));

      wait_check_idle(status);
      if (status[18:16] != 3'b010 || int'(status[12:0]) != fired)
        sb.error($sformatf("round %0d: CHECK_STATUS %08x, expected done with %0d fired by the words of the start", round,
                           status, fired));
      stored = fired < popped + 256 ? fired : popped + 256;
      read_check_results(fired, popped, stored, $sformatf("check with writes while busy, round %0d", round));
      for (int k = 0; k < 8; k++)
        expect_reg(12'(`TAK_R_CHECK_WORD0 + 4 * k), {14'h0, later_words[k]}, 32'hFFFF_FFFF,
                   $sformatf("round %0d: CHECK_WORD%0d written while busy", round, k));
      expect_reg(`TAK_R_CHECK_CTRL, {24'h0, later_mask}, 32'hFFFF_FFFF, $sformatf("round %0d: CHECK_CTRL written while busy", round));
      $display("round %0d: %0d fired, %0d popped and %0d empty reads while busy", round, fired, popped, zeros);
      reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    end
    set_run_quiet(1);
    random_events(4, 4, 0, 40);
  endtask

  // ID and SIZES as the register table gives them, the same on every build
  localparam bit [31:0] ID_RELEASE = 32'h5441_4B12;
  localparam bit [31:0] SIZES_VALUE = {12'd256, 12'd256, 8'd8};

  task automatic check_version(string when);
    bit [31:0] value;
    bit [31:0] build = NUM_BANKS == 8 ? 32'h0002_0008 : NUM_BANKS == 1 && BANK_PATTERNS == 16 ? 32'h0000_1001 :
                       32'h0002_0001;
    reg_read(`TAK_R_ID, value);
    if (value != ID_RELEASE)
      sb.error($sformatf("ID reads %08x %s: code %06x, release %0d.%0d, expected %08x", value, when, value[31:8],
                         value[7:4], value[3:0], ID_RELEASE));
    reg_read(`TAK_R_SIZES, value);
    if (value != SIZES_VALUE)
      sb.error($sformatf("SIZES reads %08x %s: %0d layers, %0d sectors, %0d hits, expected %08x", value, when,
                         value[7:0], value[19:8], value[31:20], SIZES_VALUE));
    expect_reg(`TAK_R_BUILD, build, 32'hFFFF_FFFF, {"BUILD ", when});
  endtask

  task automatic test_diag_version(); /*verilator no_inline_task*/
    max_cycles = 1000000;
    if (ID_RELEASE[31:8] != {"T", "A", "K"} || ID_RELEASE[7:4] != 4'd1 || ID_RELEASE[3:0] != 4'd2)
      $fatal(1, "TEST FAILED: the testbench's ID value does not spell TAK release 1.2");
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    check_version("after the port reset");
    random_events(NUM_BANKS > 1 ? 2 : 6, 5, 0, 20);
    wait_drained(50);
    reg_write(`TAK_R_ID, ~ID_RELEASE);
    reg_write(`TAK_R_SIZES, ~SIZES_VALUE);
    partial_write(`TAK_R_SIZES, 32'h0, 4'h3, UNMAPPED, 0);
    check_version("after writes");
    random_events(NUM_BANKS > 1 ? 2 : 6, 5, 0, 20);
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
      "diag_spy_tagfault": test_diag_spy_tagfault();
      "diag_stop_lost_tlast": test_diag_stop_lost_tlast();
      "diag_version": test_diag_version();
      "diag_commit_flush": test_diag_commit_flush();
      "diag_check_ovf_read": test_diag_check_ovf_read();
      "diag_check_after_load": test_diag_check_after_load();
      "diag_stop_late": test_diag_stop_late();
      "diag_spy_read_meet": test_diag_spy_read_meet();
      "diag_cut_six": test_diag_cut_six();
      "diag_check_tree_busy": test_diag_check_tree_busy();
      "diag_meet_read": test_diag_meet_read();
      "diag_meet_clear": test_diag_meet_clear();
      "diag_meet_sticky": test_diag_meet_sticky();
      "diag_meet_release": test_diag_meet_release();
      "diag_meet_same_register": test_diag_meet_same_register();
      "diag_flush_twice": test_diag_flush_twice();
      "diag_flush_load": test_diag_flush_load();
      "diag_check_write_busy": test_diag_check_write_busy();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
