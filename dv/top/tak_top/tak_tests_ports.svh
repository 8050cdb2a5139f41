// Cases judged at the ports: check-pattern overflow, load address wrap, AXI4-Lite and port resets

  // ------------------------------------------------------------------
  // Check-pattern overflow, read as it fills
  // ------------------------------------------------------------------
  // A one-bank check is busy for a little over 512 cycles. The read gaps are chosen so that fewer
  // than fired - 264 reads fit in OVF_WINDOW cycles, which makes the overflow certain. A
  // CHECK_RESULT read takes at least READ_CYCLES cycles besides its gap.
  localparam int OVF_WINDOW = 800;
  localparam int READ_CYCLES = 3;

  // Layer 7 of the fired patterns lies above every module range, so no other pattern has it
  function automatic bit [15:0] ovf_bank(int fired, bit block);
    bit [15:0] ss = 16'hC000 | 16'($urandom_range(16'h3FFF));
    int addresses[$];
    int first = urange(0, PATTERNS - fired);
    tables.random_bank(PATTERNS, 5, 30, 25);
    for (int a = 0; a < PATTERNS; a++) addresses.push_back(a);
    if (!block) addresses.shuffle();
    for (int i = 0; i < fired; i++) begin
      int a = block ? first + i : addresses[i];
      if (tables.pattern[a] == 0) tables.pattern[a] = tables.random_pattern(30);
      tables.pattern[a][18 * 7 +: 16] = ss;
    end
    return ss;
  endfunction

  task automatic ovf_trial(int trial, int fired, bit block); /*verilator no_inline_task*/
    load_beat_t beats[$];
    bit [17:0] words[8];
    bit [15:0] ss;
    bit [31:0] value;
    bit [31:0] status;
    int expected;
    int gap_low;
    int gap_high;
    int got[$];
    int reads = 0;
    longint first_read = -1;
    longint last_read = 0;
    bit busy = 1;
    longint start;
    string name = $sformatf("trial %0d", trial);

    ss = ovf_bank(fired, block);
    tables.pack_patterns(beats, 0, PATTERNS);
    load(beats);
    wait_status_idle();

    foreach (words[l]) words[l] = 18'($urandom);
    words[7] = {2'($urandom_range(3)), ss};
    write_check_words(words);
    expected = tak_model_check(packed_check_words(), 8'h80);
    if (expected != fired) sb.error($sformatf("%s: model fires %0d patterns, %0d were loaded", name, expected, fired));

    gap_low = (OVF_WINDOW + fired - 265) / (fired - 264) - READ_CYCLES;
    if (gap_low < 0) gap_low = 0;
    gap_high = gap_low + urange(0, gap_low + 4);

    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    reg_write(`TAK_R_CHECK_CTRL, 32'h180);
    start = cycle;

    // Read along the check, then drain what it stored
    forever begin
      int id;
      if (cycle > start + 100000) begin
        sb.error($sformatf("%s: CHECK_RESULT still read after %0d cycles, %0d addresses so far", name, cycle - start, got.size()));
        break;
      end
      clocks(urange(gap_low, gap_high));
      id = axi_submit(0, `TAK_R_CHECK_RESULT, 0);
      axi_wait(id);
      value = axi_result[id];
      if (first_read < 0) first_read = axi_accept_cycle[id];
      last_read = axi_accept_cycle[id];
      reads++;
      if (value[31]) begin
        if (value[30:12] != 0) sb.error($sformatf("%s: CHECK_RESULT %08x has reserved bits set", name, value));
        got.push_back(int'(value[11:0]));
      end else begin
        if (value != 0) sb.error($sformatf("%s: empty CHECK_RESULT reads %08x", name, value));
        if (!busy) break;
        reg_read(`TAK_R_CHECK_STATUS, status);
        busy = status[16];
      end
    end

    // Status, flag and the prefix
    reg_read(`TAK_R_CHECK_STATUS, status);
    if (status[18:16] != 3'b010 || int'(status[12:0]) != expected)
      sb.error($sformatf("%s: CHECK_STATUS %08x, expected done with %0d fired", name, status, expected));
    reg_read(`TAK_R_STICKY, value);
    if (!value[`TAK_F_CHECK_OVF]) sb.error($sformatf("%s: CHECK_OVF clear after %0d fired and %0d read", name, expected, got.size()));
    if (got.size() >= expected) sb.error($sformatf("%s: all %0d addresses read, none lost to the overflow", name, got.size()));
    if (got.size() < 256) sb.error($sformatf("%s: only %0d addresses stored before the FIFO was full", name, got.size()));
    foreach (got[i])
      if (got[i] != tak_model_check_address(i)) begin
        sb.error($sformatf("%s: stored entry %0d is %0d, the ascending result has %0d there (%0d read, %0d fired)", name, i,
                           got[i], tak_model_check_address(i), got.size(), expected));
        for (int j = i - 2; j <= i + 2; j++)
          if (j >= 0 && j < got.size()) $display("  entry %0d: read %0d, result %0d", j, got[j], tak_model_check_address(j));
        break;
      end
    $display("check_ovf_prefix %s: %0d fired (%0s), read gaps %0d to %0d, %0d reads in %0d cycles, %0d addresses read",
             name, expected, block ? "one block" : "spread", gap_low, gap_high, reads, last_read - first_read, got.size());
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
  endtask

  task automatic test_check_ovf_prefix(); /*verilator no_inline_task*/
    int trials = 6;
    void'($value$plusargs("trials=%d", trials));
    max_cycles = 200000 + 40000 * trials;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 40);
    stop_for_check();

    // Pattern counts from 300 to 500, spread over the bank or in one block
    for (int t = 0; t < trials; t++) begin
      int fired = (trials > 1 ? 300 + 200 * t / (trials - 1) : 400) + urange(-12, 12);
      if (fired < 300) fired = 300;
      if (fired > 500) fired = 500;
      ovf_trial(t, fired, t % 2 == 1);
    end

    set_run_quiet(1);
    random_events(4, 4, 0, 40);
  endtask

  // ------------------------------------------------------------------
  // Load packets that wrap from 0xFFFF to 0
  // ------------------------------------------------------------------
  // The new module entries of layer 0 map to superstrips from WRAP_SS on, which no other module
  // reaches, so hits planted on them can only come through the new entries.
  localparam bit [15:0] WRAP_SS = 16'h9000;
  localparam int WRAP_MODULE_PATTERNS = 8;
  localparam int WRAP_MODULE_BASE = 32;

  int wrap_cset_roads[$];

  function automatic bit [53:0] wrap_module(int index);
    return tables.make_module(-20000 + 1000 * index, urange(0, 3), WRAP_SS + 16'h400 * index + urange(0, 255), urange(100, 250),
                              1, 1);
  endfunction

  // Every target gets one packet of holes + kept entries from 0x10000 - holes on
  task automatic wrap_packets(int holes, int kept, ref bit [143:0] lost[$]); /*verilator no_inline_task*/
    load_beat_t beats[$];
    int start = 'h10000 - holes;
    int count = holes + kept;

    // Module table, layer 0 from module 0 on
    tables.header(beats, 1, start, count);
    for (int i = 0; i < count; i++) begin
      bit [53:0] entry = wrap_module(i);
      if (i >= holes) begin
        tables.module_entry[i - holes] = entry;
        tables.module_loaded[i - holes] = 1;
      end
      tables.data_beat(beats, {10'h0, entry}, i == count - 1);
    end

    // Patterns from address 0 on
    lost.delete();
    tables.header(beats, 0, start, count);
    for (int i = 0; i < count; i++) begin
      bit [143:0] pattern = tables.random_pattern(30);
      if (i >= holes) tables.pattern[i - holes] = pattern;
      else lost.push_back(pattern);
      tables.data_beat(beats, pattern[63:0], 0);
      tables.data_beat(beats, pattern[127:64], 0);
      tables.data_beat(beats, {48'h0, pattern[143:128]}, i == count - 1);
    end

    // Sector table, each kept entry moved to another sector
    tables.header(beats, 2, start, count);
    for (int i = 0; i < count; i++) begin
      bit [7:0] sector = 8'(urange(0, tables.sectors_used - 1));
      if (i >= holes) begin
        sector = 8'((int'(tables.sector[i - holes]) + urange(1, tables.sectors_used - 1)) % tables.sectors_used);
        tables.sector[i - holes] = sector;
      end
      tables.data_beat(beats, {56'h0, sector}, i == count - 1);
    end

    // Constant sets from sector 0 on
    tables.header(beats, 3, start, count);
    for (int i = 0; i < count; i++) begin
      bit [1535:0] set = tables.make_cset(11, urange(8, 14), 10, 17, 2000);
      if (i >= holes) tables.cset[i - holes] = set;
      for (int w = 0; w < 24; w++) tables.data_beat(beats, set[64 * w +: 64], i == count - 1 && w == 23);
    end

    // Patterns whose layer 0 lies on the new module entries
    for (int m = 0; m < kept; m++) begin
      bit [53:0] entry = tables.module_entry[m];
      int first = WRAP_MODULE_BASE + WRAP_MODULE_PATTERNS * m;
      for (int a = first; a < first + WRAP_MODULE_PATTERNS; a++) begin
        tables.pattern[a] = tables.random_pattern(30);
        tables.pattern[a][15:0] = entry[`TAK_MT_BASE] + 16'(urange(0, int'(entry[`TAK_MT_COUNT]) - 1));
        tables.pattern[a][17:16] = 2'b00;
      end
      tables.pack_patterns(beats, first, WRAP_MODULE_PATTERNS);
    end

    load(beats);
    wait_status_idle();

    wrap_cset_roads.delete();
    for (int a = 0; a < PATTERNS; a++)
      if (tables.pattern[a] != 0 && tables.sector[a] < kept) wrap_cset_roads.push_back(a);
  endtask

  // Events that plant the wrapped patterns, the patterns on the new module entries and roads of
  // the new constant sets
  task automatic wrap_events(int count, int kept); /*verilator no_inline_task*/
    for (int e = 0; e < count; e++) begin
      tak_event ev = gen.random_event(next_tag, urange(0, 3), 16'h0);
      gen.plant(ev, urange(0, kept - 1), 8'hFF, 1, 2, 16'h0);
      gen.plant(ev, WRAP_MODULE_BASE + urange(0, WRAP_MODULE_PATTERNS * kept - 1), 8'hFF, 1, 2, 16'h0);
      if (wrap_cset_roads.size() > 0)
        gen.plant(ev, wrap_cset_roads[urange(0, wrap_cset_roads.size() - 1)], 8'hFF, 1, 1, 16'h0);
      ev.shuffle_hits();
      ev.word_gap_percent = 5;
      ev.word_gap_max = 4;
      send_next(ev, cycle + urange(0, 40));
      while (queued_words() > 300) @(posedge clk);
    end
  endtask

  task automatic wrap_round(int round); /*verilator no_inline_task*/
    int holes = round == 0 ? 1 : urange(1, 3);
    int kept = round == 0 ? 1 : urange(1, 3);
    bit [143:0] lost[$];
    bit [17:0] words[8];
    bit [31:0] value;
    int fired;

    stop_for_check();
    $display("load_wrap round %0d: every target from address %04x, %0d holes and %0d entries from 0", round,
             'h10000 - holes, holes, kept);
    wrap_packets(holes, kept, lost);
    check_reg(`TAK_R_STICKY, ~sb.sticky_ignore, $sformatf("STICKY after the wrapped packets of round %0d", round));
    reg_read(`TAK_R_STICKY, value);
    if (!value[`TAK_F_LOAD_HOLE] || value[`TAK_F_LOAD_FORMAT])
      sb.error($sformatf("round %0d: STICKY %08x after the wrapped packets, expected LOAD_HOLE alone of the load flags", round,
                         value));

    // Check-pattern finds each kept entry at its wrapped address
    for (int a = 0; a < kept; a++) begin
      bit found = 0;
      check_words_of(a, words);
      write_check_words(words);
      check_run(8'hFF, $sformatf("round %0d, pattern entry at address %0d", round, a), fired);
      for (int i = 0; i < fired; i++) if (tak_model_check_address(i) == a) found = 1;
      if (!found) sb.error($sformatf("round %0d: the model does not find address %0d for its own entry", round, a));
    end
    foreach (lost[i]) begin
      for (int l = 0; l < 8; l++) words[l] = lost[i][18 * l +: 18];
      write_check_words(words);
      check_run(8'hFF, $sformatf("round %0d, pattern entry %0d on a hole", round, i), fired);
    end
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_LOAD_HOLE);

    set_run_quiet(1);
    wrap_events(12, kept);
    wait_drained(50);
  endtask

  task automatic test_load_wrap(); /*verilator no_inline_task*/
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 200000 + 60000 * rounds;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h01, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(3, 4, 0, 40);
    for (int round = 0; round < rounds; round++) wrap_round(round);
  endtask

  // ------------------------------------------------------------------
  // AXI4-Lite responses while rst_n is low
  // ------------------------------------------------------------------
  // Sampled at the falling edge, so that the first cycle with rst_n low, which no rising edge has
  // sampled yet, is judged as well
  bit reset_watch = 0;
  int reset_watch_cycles = 0;

  function automatic string high_in_reset();
    string text = "";
    if (s_axil_awready) text = {text, " awready"};
    if (s_axil_wready) text = {text, " wready"};
    if (s_axil_arready) text = {text, " arready"};
    if (s_axil_bvalid) text = {text, " bvalid"};
    if (s_axil_rvalid) text = {text, " rvalid"};
    if (s_hit_tready != 8'h0) text = {text, $sformatf(" s_hit_tready %02x", s_hit_tready)};
    if (s_load_tready) text = {text, " s_load_tready"};
    if (s_chain_tready) text = {text, " s_chain_tready"};
    if (m_track_tvalid) text = {text, " m_track_tvalid"};
    if (m_mon_tvalid) text = {text, " m_mon_tvalid"};
    return text;
  endfunction

  // The string is assigned, not initialized, because an initializer in a static block runs once
  always @(negedge clk)
    if (reset_watch && !rst_n) begin
      string high;
      high = high_in_reset();
      reset_watch_cycles++;
      if (high.len() > 0)
        sb.error($sformatf("cycle %0d: rst_n low and%0s high, %0d rising edges have sampled rst_n low", cycle, high,
                           cycle - reset_start_cycle));
    end

  task automatic held_response_reset(int round, int length); /*verilator no_inline_task*/
    int axi_id;
    longint start;
    longint first;

    // Traffic on the lanes and outputs
    track_ready_percent = urange(30, 100);
    mon_ready_percent = urange(30, 100);
    repeat (urange(1, 3)) send_next(road_heavy_event(next_tag), cycle + urange(0, 40));
    clocks(urange(5, 150));
    wait_axi_idle();

    // Both responses offered and held
    @(negedge clk);
    start = cycle;
    axi_bready = 1'b0;
    axi_rready = 1'b0;
    axi_id = axi_submit_pair(`TAK_R_IRQ_MASK, $urandom, `TAK_R_ID);
    while (!(s_axil_bvalid && s_axil_rvalid) && cycle < start + 200) @(negedge clk);
    if (!(s_axil_bvalid && s_axil_rvalid))
      sb.error($sformatf("round %0d: bvalid %0d and rvalid %0d, 200 cycles after a write and a read", round, s_axil_bvalid,
                         s_axil_rvalid));
    clocks(urange(0, 6));
    $display("round %0d: port reset for %0d edges at cycle %0d with bvalid and rvalid held, %0d hit words queued", round,
             length, cycle, queued_words());

    reset_request = length;
    do @(negedge clk); while (rst_n);
    offer_first_transfers(round, axi_id);
    do @(negedge clk); while (!rst_n);
    first = reset_release_cycle;
    @(negedge clk);
    check_first_transfers("held responses", round, axi_id, first);

    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    wait_sent();
    clocks(40);
    check_registers($sformatf("after the port reset of round %0d", round));
  endtask

  task automatic test_axil_reset_valid(); /*verilator no_inline_task*/
    int rounds = 12;
    bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    string high;
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 200000 + 40000 * rounds;

    // Power-up, before the first rising edge
    #0;
    high = high_in_reset();
    if (high.len() > 0) sb.error($sformatf("rst_n low and%0s high before the first clock edge", high));
    reset_watch = 1;
    check_reset_ports = 1;

    random_tables();
    bring_up(PATTERNS, m0, m1, 8000);
    random_events(3, 5, 0, 20);
    for (int round = 0; round < rounds; round++) begin
      held_response_reset(round, 1 + round % 4);
      commit(m0, m1, 0, 0);
      set_run_quiet(1);
      random_events(urange(2, 4), 5, 0, 20);
      wait_drained(50);
    end
    reset_watch = 0;
    $display("axil_reset_valid: %0d cycles with rst_n low judged", reset_watch_cycles);
  endtask

  // ------------------------------------------------------------------
  // Port resets of exactly one edge
  // ------------------------------------------------------------------
  // The testbench power-up holds rst_n low for one edge more than it is asked for, so this one
  // takes over before the first edge
  task automatic power_up(int edges);
    powered = 1;
    reset_start_cycle = 0;
    reset_port_cycles = '{default: 0};
    port_reset_state();
    reset_left = edges;
    while (reset_left != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // A chip ID, and sometimes the downstream bit, so that the active setting differs from its reset
  // value at the next port reset
  task automatic start_chained(bit [31:0] m0, bit [31:0] m1);
    reg_write(`TAK_R_CHAIN, {22'h0, 1'(chance(50)), 5'h0, 4'(urange(1, 15))});
    commit(m0, m1, 0, 0);
    set_run_quiet(1);
  endtask

  task automatic one_edge_reset(int round); /*verilator no_inline_task*/
    int axi_id;
    longint first;
    track_ready_percent = urange(40, 100);
    mon_ready_percent = urange(40, 100);
    repeat (urange(2, 5)) send_next(road_heavy_event(next_tag), cycle + urange(0, 60));
    clocks(urange(10, 600));
    wait_axi_idle();
    $display("round %0d: one-edge port reset at cycle %0d, active chain setting %03x, %0d hit words queued", round, cycle,
             chain_active, queued_words());

    reset_request = 1;
    do @(negedge clk); while (rst_n);
    offer_first_transfers(round, axi_id);
    do @(negedge clk); while (!rst_n);
    first = reset_release_cycle;
    @(negedge clk);
    check_first_transfers("one-edge reset", round, axi_id, first);

    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    wait_sent();
    clocks(40);
    check_registers($sformatf("after the one-edge reset of round %0d", round));
  endtask

  task automatic test_reset_one_edge(); /*verilator no_inline_task*/
    int rounds = 8;
    int power_edges = 1;
    bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("power_edges=%d", power_edges));
    max_cycles = 200000 + 40000 * rounds;
    power_up(power_edges);
    check_reset_ports = 1;

    // Bring-up without a further reset
    random_tables();
    expect_reg(`TAK_R_ID, `TAK_ID_VALUE, 32'hFFFF_FFFF, "ID");
    expect_reg(`TAK_R_STATUS, 32'h1, 32'h0000_FF3F, "STATUS after the power-up");
    check_walk(reset_release_cycle, "power-up");
    check_registers("after the power-up");
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, 8000);
    start_chained(m0, m1);
    random_events(4, 5, 0, 20);

    for (int round = 0; round < rounds; round++) begin
      one_edge_reset(round);
      start_chained(m0, m1);
      random_events(urange(2, 4), 5, 0, 20);
      wait_drained(50);
    end
  endtask

  function automatic bit ports_test(string name);
    case (name)
      "check_ovf_prefix", "load_wrap", "axil_reset_valid", "reset_one_edge": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_ports_test(string name);
    case (name)
      "check_ovf_prefix": test_check_ovf_prefix();
      "load_wrap": test_load_wrap();
      "axil_reset_valid": test_axil_reset_valid();
      default: test_reset_one_edge();
    endcase
  endtask
