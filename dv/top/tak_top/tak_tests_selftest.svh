// Bank self-test runs of tb_tak_top, and the upset paths they rest on

`include "tak_tb_faults.svh"

  import "DPI-C" function void tak_model_selftest_hold(input int hold);
  import "DPI-C" function int tak_model_selftest_busy();
  import "DPI-C" function int tak_model_selftest_end(input int unsigned status, input int unsigned errors);
  import "DPI-C" function int tak_model_selftest_record(input int unsigned value);
  import "DPI-C" function string tak_model_selftest_message();
  import "DPI-C" function int tak_model_selftest_total();
  import "DPI-C" function int tak_model_selftest_before(input int address);
  import "DPI-C" function int unsigned tak_model_selftest_record_word(input int index);
  import "DPI-C" function int tak_model_selftest_checks();
  import "DPI-C" function int tak_model_selftest_skips();
  import "DPI-C" function int tak_model_selftest_fired_others();

  localparam bit [11:0] SELFTEST_CTRL = 12'h0E0;
  localparam bit [11:0] SELFTEST_STATUS = 12'h0E4;
  localparam bit [11:0] SELFTEST_ERRORS = 12'h0E8;
  localparam bit [11:0] SELFTEST_RECORD = 12'h0EC;
  localparam int SELFTEST_BUSY = 16;
  localparam int SELFTEST_DONE = 17;
  localparam int SELFTEST_PASS = 18;
  localparam int SELFTEST_REFUSED = 19;
  localparam int SELFTEST_ABORTED = 20;
  localparam int SELFTEST_LOST = 21;
  localparam int SELFTEST_ERR = 19;
  localparam int SELFTEST_FIFO_DEPTH = 16;
  localparam int STATUS_WALK = 6;
  localparam int STATUS_SELFTEST = 7;
  localparam int WALK_SPREAD = 4;
  localparam int ABORT_LIMIT = 16;
  localparam int CHECK_BUDGET = 16;

  // ------------------------------------------------------------------
  // Monitor words as the port gives them
  // ------------------------------------------------------------------
  bit [31:0] mon_seen[$];

  always @(posedge clk)
    if (!rst_n) mon_seen.delete();
    else if (m_mon_tvalid && mon_ready) mon_seen.push_back(m_mon_tdata);

  // Index of the road word of a road at or after a mark, or -1
  function automatic int road_word_at(int road, int mark);
    for (int i = mark; i < mon_seen.size(); i++)
      if (mon_seen[i][31:30] == 2'd0 && int'(mon_seen[i][11:0]) == road) return i;
    return -1;
  endfunction

  // ------------------------------------------------------------------
  // Self-test access
  // ------------------------------------------------------------------
  int     selftest_first;
  int     selftest_count;
  longint selftest_effect;
  longint selftest_end_cycle;
  int     selftest_newest_record;
  longint selftest_newest_record_cycle;
  int     selftest_current;
  bit     selftest_reading = 0;
  bit     selftest_reader_active = 0;
  int     selftest_reader_gap = 20;
  int     selftest_runs = 0;
  int     selftest_runs_with_records = 0;
  longint selftest_checked = 0;
  longint selftest_cycles = 0;

  // Cover points of the engine, counted from the model's view of every run judged
  int selftest_cover[string];

  function automatic void cover_hit(string name, int count = 1);
    if (count <= 0) return;
    if (selftest_cover.exists(name)) selftest_cover[name] += count;
    else selftest_cover[name] = count;
  endfunction

  function automatic void cover_run(bit [31:0] status, bit [31:0] errors);
    int limit = status[SELFTEST_DONE] ? selftest_first + selftest_count : int'(status[12:0]);
    int kind2 = 0;
    for (int i = 0; i < tak_model_selftest_total(); i++) begin
      bit [31:0] word = tak_model_selftest_record_word(i);
      if (int'(word[11:0]) >= limit) break;
      if (word[25:24] == 2'd1) cover_hit("kind 1 record");
      else begin
        cover_hit("kind 2 record");
        kind2++;
      end
    end
    if (status[SELFTEST_DONE]) begin
      cover_hit(status[SELFTEST_PASS] ? "run passed" : "run done with records");
      cover_hit("address checked", tak_model_selftest_checks());
      cover_hit("zero word skipped", tak_model_selftest_skips());
      cover_hit("duplicate fired", tak_model_selftest_fired_others() - kind2);
      if (selftest_count == built_patterns()) cover_hit("whole range");
      else if (selftest_count == 1) cover_hit("range of one address");
      else cover_hit("partial range");
      if (selftest_first + selftest_count == built_patterns()) cover_hit("range ending at N");
    end
    if (status[SELFTEST_ABORTED]) cover_hit("run aborted");
    if (status[SELFTEST_LOST]) cover_hit("record lost");
    if (errors[15:0] == 16'hFFFF) cover_hit("error count saturated");
    if (status[SELFTEST_REFUSED]) cover_hit("refused start beside the end of a run");
  endfunction

  task automatic report_selftest_cover();
    foreach (selftest_cover[name]) $display("selftest cover: %0s %0d", name, selftest_cover[name]);
  endtask

  function automatic bit [31:0] selftest_word(int first, int count);
    return {1'b1, 2'b0, 13'(count), 4'h0, 12'(first)};
  endfunction

  function automatic int built_patterns();
    return NUM_BANKS * BANK_PATTERNS;
  endfunction

  task automatic read_at(bit [11:0] address, output bit [31:0] value, output longint accepted);
    int id = axi_submit(0, address, 0);
    axi_wait(id);
    value = axi_result[id];
    accepted = axi_accept_cycle[id];
  endtask

  task automatic record_step(output bit [31:0] value);
    longint accepted;
    read_at(SELFTEST_RECORD, value, accepted);
    if (!tak_model_selftest_record(value))
      sb.error($sformatf("SELFTEST_RECORD read at cycle %0d gives %08x: %s", accepted, value,
                         tak_model_selftest_message()));
    if (value[31]) begin
      selftest_newest_record = int'(value[11:0]);
      selftest_newest_record_cycle = accepted;
      if (selftest_reading) cover_hit("record read while busy");
    end
  endtask

  // A start write. The model judges it as the specification does, and the block must agree. A
  // sweep that needs the next write soon after leaves out the status read.
  task automatic start_step(int first, int count, output bit accepted, input string name, input bit look);
    bit [31:0] status;
    bit [31:0] expected;
    reg_write(SELFTEST_CTRL, selftest_word(first, count));
    selftest_effect = response_cycle;
    expected = tak_model_reg_read({20'h0, SELFTEST_STATUS});
    accepted = !expected[SELFTEST_REFUSED];
    if (!accepted) cover_hit(tak_model_selftest_busy() ? "start refused while busy" : "start refused");
    if (accepted) begin
      selftest_first = first;
      selftest_count = count;
      selftest_newest_record = -1;
      selftest_newest_record_cycle = -1;
      selftest_current = first;
    end
    if (!look) return;
    reg_read(SELFTEST_STATUS, status);
    if (accepted && status[SELFTEST_REFUSED])
      sb.error($sformatf("%s: the block refused the start of %0d addresses from %0d (SELFTEST_STATUS %08x)", name,
                         count, first, status));
    else if (accepted && !status[SELFTEST_BUSY] && !status[SELFTEST_DONE] && !status[SELFTEST_ABORTED])
      sb.error($sformatf("%s: SELFTEST_STATUS %08x after an accepted start of %0d addresses from %0d", name, status,
                         count, first));
    else if (!accepted && !status[SELFTEST_REFUSED])
      sb.error($sformatf("%s: the block took the start of %0d addresses from %0d, which must be refused (SELFTEST_STATUS %08x)",
                         name, count, first, status));
    else if (!accepted && !tak_model_selftest_busy() && status != expected)
      sb.error($sformatf("%s: SELFTEST_STATUS %08x after a refused start, model %08x", name, status, expected));
  endtask

  // The design budget of a run: 16 cycles per checked address and one more for every skipped
  // address and every fired address other than the checked one
  function automatic longint selftest_budget();
    return longint'(CHECK_BUDGET) * tak_model_selftest_checks() + tak_model_selftest_skips() +
           tak_model_selftest_fired_others();
  endfunction

  // Status reads until busy clears. The current address never decreases and stays above every
  // record read, and STATUS shows the self-test busy between two busy reads.
  task automatic wait_step(output bit [31:0] status, input string name, input longint limit);
    bit [31:0] overall;
    longint accepted;
    longint start = cycle;
    bit between = 0;
    int polls = 0;
    if (limit == 0) limit = 4000 + 8 * selftest_budget();
    forever begin
      read_at(SELFTEST_STATUS, status, accepted);
      if (int'(status[12:0]) < selftest_current || int'(status[12:0]) > selftest_first + selftest_count ||
          int'(status[12:0]) < selftest_first)
        sb.error($sformatf("%s: current address %0d at cycle %0d, after %0d, in a range of %0d from %0d", name,
                           status[12:0], accepted, selftest_current, selftest_count, selftest_first));
      if (selftest_newest_record_cycle >= 0 && selftest_newest_record_cycle < accepted &&
          int'(status[12:0]) <= selftest_newest_record)
        sb.error($sformatf("%s: current address %0d at cycle %0d, but a record of address %0d was read before", name,
                           status[12:0], accepted, selftest_newest_record));
      selftest_current = int'(status[12:0]);
      if (!status[SELFTEST_BUSY]) break;
      if (between && (!overall[STATUS_SELFTEST] || overall[0] || overall[4]))
        sb.error($sformatf("%s: STATUS %08x between two busy self-test reads", name, overall));
      if (cycle > start + limit)
        $fatal(1, "TEST FAILED: %s still busy after %0d cycles, SELFTEST_STATUS %08x", name, cycle - start, status);
      polls++;
      between = polls % 3 == 0;
      if (between) reg_read(`TAK_R_STATUS, overall);
    end
    selftest_end_cycle = accepted;
  endtask

  task automatic selftest_stop_reader();
    selftest_reading = 0;
    while (selftest_reader_active) @(posedge clk);
  endtask

  // SELFTEST_RECORD reads in the background of a run
  task automatic selftest_start_reader();
    selftest_reading = 1;
    selftest_reader_active = 1;
    fork
      begin
        while (selftest_reading) begin
          bit [31:0] value;
          clocks(urange(0, selftest_reader_gap));
          if (!selftest_reading) break;
          record_step(value);
        end
        selftest_reader_active = 0;
      end
    join_none
  endtask

  // Reads until the first 0, each handed to the model, and one more
  task automatic drain_step(string name);
    bit [31:0] value;
    int reads = 0;
    int limit = tak_model_selftest_total() + 2 * SELFTEST_FIFO_DEPTH;
    do begin
      record_step(value);
      reads++;
    end while (value[31] && reads < limit);
    if (value[31]) sb.error($sformatf("%s: SELFTEST_RECORD still gives records after %0d reads", name, reads));
    record_step(value);
  endtask

  // The end of a run against the model, with the records left in the FIFO
  task automatic judge_step(bit [31:0] status, string name);
    bit [31:0] errors;
    selftest_stop_reader();
    reg_read(SELFTEST_ERRORS, errors);
    if (!tak_model_selftest_end(status, errors))
      sb.error($sformatf("%s: SELFTEST_STATUS %08x, SELFTEST_ERRORS %08x: %s", name, status, errors,
                         tak_model_selftest_message()));
    cover_run(status, errors);
  endtask

  // The outcome against the model, the records, SELFTEST_ERR and the cycles taken
  task automatic conclude_step(bit [31:0] status, string name);
    bit [31:0] errors;
    int checks = tak_model_selftest_checks();
    int skips = tak_model_selftest_skips();
    int total = tak_model_selftest_total();
    longint cycles = selftest_end_cycle - selftest_effect;
    judge_step(status, name);
    errors = tak_model_reg_read({20'h0, SELFTEST_ERRORS});
    selftest_runs++;
    if (errors != 0) selftest_runs_with_records++;
    if (status[SELFTEST_DONE]) begin
      selftest_checked += checks;
      selftest_cycles += cycles;
    end
    $display("%s: addresses %0d to %0d, %0d checked, %0d skipped, %0d other fired, %0d records, %0s at address %0d, %0d cycles (budget %0d), %0.1f cycles per checked address",
             name, selftest_first, selftest_first + selftest_count - 1, checks, skips,
             tak_model_selftest_fired_others(), total,
             status[SELFTEST_DONE] ? (status[SELFTEST_PASS] ? "passed" : "done") :
             (status[SELFTEST_ABORTED] ? "aborted" : "ended"), status[12:0], cycles, selftest_budget(),
             checks > 0 ? real'(cycles) / real'(checks) : 0.0);
    drain_step(name);
    check_reg(`TAK_R_STICKY, 32'h1 << SELFTEST_ERR, {name, ": STICKY SELFTEST_ERR"});
  endtask

  // One whole run with run clear, optionally with record reads while it is busy
  task automatic run_step(int first, int count, string name, bit read_while_busy);
    bit accepted;
    bit [31:0] status;
    start_step(first, count, accepted, name, 1);
    if (!accepted) begin
      sb.error($sformatf("%s: the model refuses the start of %0d addresses from %0d", name, count, first));
      return;
    end
    if (read_while_busy) selftest_start_reader();
    wait_step(status, name, 0);
    conclude_step(status, name);
  endtask

  // ------------------------------------------------------------------
  // Steps run by one process
  // ------------------------------------------------------------------
  // Every task is inlined at each of its calls, and the runs below call these steps dozens of times.
  // So the runs hand each step to one process, in which its code is compiled only once.
  localparam int STEP_START = 0;
  localparam int STEP_WAIT = 1;
  localparam int STEP_JUDGE = 2;
  localparam int STEP_CONCLUDE = 3;
  localparam int STEP_RUN = 4;
  localparam int STEP_DRAIN = 5;
  localparam int STEP_RECORD = 6;
  localparam int STEP_BRING_UP = 7;
  localparam int STEP_EVENTS = 8;
  localparam int STEP_PAUSE = 9;
  localparam int STEP_RESUME = 10;
  localparam int STEP_RELOAD = 11;
  localparam int STEP_DEPOSIT_PATTERN = 12;
  localparam int STEP_DEPOSIT_COPY = 13;
  localparam int STEP_READ = 14;
  localparam int STEP_STICK = 15;

  int         steps_asked = 0;
  int         steps_done = 0;
  int         step_kind;
  int         step_first;
  int         step_count;
  bit         step_flag;
  longint     step_limit;
  string      step_name;
  bit [31:0]  step_value;
  bit [143:0] step_word;
  int         step_addresses[$];
  bit         step_accepted;
  bit [31:0]  step_result;
  bit [143:0] step_word_read;
  bit         step_enable_read;
  int         step_layer;
  int         step_stuck;

  initial
    forever begin
      wait (steps_asked != steps_done);
      case (step_kind)
        STEP_START: start_step(step_first, step_count, step_accepted, step_name, step_flag);
        STEP_WAIT: wait_step(step_result, step_name, step_limit);
        STEP_JUDGE: judge_step(step_value, step_name);
        STEP_CONCLUDE: conclude_step(step_value, step_name);
        STEP_RUN: run_step(step_first, step_count, step_name, step_flag);
        STEP_DRAIN: drain_step(step_name);
        STEP_RECORD: record_step(step_result);
        STEP_BRING_UP: bring_up_step(step_value);
        STEP_EVENTS: random_events(step_count, 5, 0, 40);
        STEP_PAUSE: stop_for_check();
        STEP_RESUME: set_run_quiet(1);
        STEP_RELOAD: reload_step(step_addresses);
        STEP_DEPOSIT_PATTERN: deposit_pattern_step(step_first, step_word, step_flag);
        STEP_DEPOSIT_COPY: deposit_copy_step(step_first, step_word);
        STEP_READ: upset_access(step_flag, step_first, 0, step_word_read, step_enable_read);
        STEP_STICK: stick_match(step_first, step_count, step_layer, step_stuck);
        default: $fatal(1, "TEST FAILED: unknown step %0d", step_kind);
      endcase
      steps_done++;
    end

  task automatic step(int kind);
    step_kind = kind;
    steps_asked++;
    wait (steps_done == steps_asked);
  endtask

  task automatic selftest_start(int first, int count, output bit accepted, input string name = "start",
                                input bit look = 1);
    step_first = first;
    step_count = count;
    step_name = name;
    step_flag = look;
    step(STEP_START);
    accepted = step_accepted;
  endtask

  task automatic selftest_wait(output bit [31:0] status, input string name = "self-test", input longint limit = 0);
    step_name = name;
    step_limit = limit;
    step(STEP_WAIT);
    status = step_result;
  endtask

  task automatic selftest_judge(bit [31:0] status, string name);
    step_value = status;
    step_name = name;
    step(STEP_JUDGE);
  endtask

  task automatic selftest_conclude(bit [31:0] status, string name);
    step_value = status;
    step_name = name;
    step(STEP_CONCLUDE);
  endtask

  task automatic selftest_run(int first, int count, string name, bit read_while_busy = 0);
    step_first = first;
    step_count = count;
    step_name = name;
    step_flag = read_while_busy;
    step(STEP_RUN);
  endtask

  task automatic selftest_drain(string name);
    step_name = name;
    step(STEP_DRAIN);
  endtask

  task automatic selftest_read_record(output bit [31:0] value);
    step(STEP_RECORD);
    value = step_result;
  endtask

  task automatic selftest_bring_up(bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0));
    step_value = m0;
    step(STEP_BRING_UP);
  endtask

  task automatic traffic(int count);
    step_count = count;
    step(STEP_EVENTS);
  endtask

  task automatic pause_run();
    step(STEP_PAUSE);
  endtask

  task automatic resume_run();
    step(STEP_RESUME);
  endtask

  task automatic reload_patterns(int addresses[$]);
    step_addresses = addresses;
    step(STEP_RELOAD);
  endtask

  task automatic deposit_pattern(int address, bit [143:0] word, bit enable);
    step_first = address;
    step_word = word;
    step_flag = enable;
    step(STEP_DEPOSIT_PATTERN);
  endtask

  task automatic deposit_copy(int address, bit [143:0] word);
    step_first = address;
    step_word = word;
    step(STEP_DEPOSIT_COPY);
  endtask

  task automatic read_pattern_flops(int address, output bit [143:0] word, output bit enable);
    step_first = address;
    step_flag = 0;
    step(STEP_READ);
    word = step_word_read;
    enable = step_enable_read;
  endtask

  task automatic read_copy_word(int address, output bit [143:0] word);
    step_first = address;
    step_flag = 1;
    step(STEP_READ);
    word = step_word_read;
  endtask

  task automatic hold_match(int slot, int held_context, int layer, int value);
    step_first = slot;
    step_count = held_context;
    step_layer = layer;
    step_stuck = value;
    step(STEP_STICK);
    if (value >= 0) cover_hit("match flop held");
  endtask

  task automatic report_selftest_cycles();
    if (selftest_checked > 0)
      $display("self-test: %0d runs, %0d with records, %0d checked addresses in %0d cycles, %0.1f cycles per checked address",
               selftest_runs, selftest_runs_with_records, selftest_checked, selftest_cycles,
               real'(selftest_cycles) / real'(selftest_checked));
  endtask

  // ------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------
  // Random patterns, some zero, some duplicates of an earlier one with other don't-care bits, and
  // two that hold don't-care bits alone. The full build loads about one address in eight, spread
  // over every bank.
  function automatic void selftest_bank(int zero_percent, int duplicate_percent);
    int share = NUM_BANKS > 1 ? 12 : 100;
    for (int a = 0; a < PATTERNS; a++) begin
      if (!chance(share) || chance(zero_percent)) tables.pattern[a] = 0;
      else if (a > 0 && chance(duplicate_percent)) begin
        int other = urange(0, a - 1);
        while (other > 0 && tables.pattern[other] == 0) other--;
        tables.pattern[a] = tables.pattern[other];
        for (int l = 0; l < 8; l++) tables.pattern[a][18 * l + 16 +: 2] = 2'($urandom_range(3));
        if (tables.pattern[a] == 0) tables.pattern[a][16] = 1'b1;
      end else tables.pattern[a] = tables.random_pattern(30);
    end
    for (int i = 0; i < 2; i++) begin
      int a = urange(0, PATTERNS - 1);
      tables.pattern[a] = 0;
      tables.pattern[a][18 * urange(0, 7) + 16 +: 2] = 2'(urange(1, 3));
    end
    if (NUM_BANKS > 1) tables.mark_used(PATTERNS, 1);
  endfunction

  function automatic void selftest_tables(int zero_percent, int duplicate_percent);
    random_tables();
    selftest_bank(zero_percent, duplicate_percent);
  endfunction

  function automatic int loaded_address();
    int a;
    do a = urange(0, PATTERNS - 1); while (tables.pattern[a] == 0);
    return a;
  endfunction

  function automatic int zero_address();
    int a;
    do a = urange(0, PATTERNS - 1); while (tables.pattern[a] != 0);
    return a;
  endfunction

  // Events with planted roads and no noise, so that an upset pattern cannot meet a stray hit
  task automatic send_planted(int addresses[$], bit [7:0] mask = 8'hFF);
    tak_event ev = new(next_tag);
    foreach (addresses[i]) gen.plant(ev, addresses[i], mask, 1, 1, 0);
    ev.shuffle_hits();
    send_next(ev);
    wait_drained(50);
  endtask

  task automatic bring_up_step(bit [31:0] m0);
    bring_up(PATTERNS, m0, mode1(16'h0, 256), 8000);
  endtask

  // ------------------------------------------------------------------
  // Upset paths, seen through check-pattern and the road warrior today
  // ------------------------------------------------------------------
  task automatic expect_fired(int address, bit fired, string name);
    int count = tak_model_check(packed_check_words(), 32'hFF);
    bit found = 0;
    for (int i = 0; i < count; i++) if (tak_model_check_address(i) == address) found = 1;
    if (found != fired)
      sb.error($sformatf("%s: the model %0s pattern %0d, which the upset must %0s", name,
                         found ? "fires" : "does not fire", address, fired ? "leave firing" : "stop"));
  endtask

  task automatic check_words_from(bit [143:0] word);
    bit [17:0] words[8];
    for (int l = 0; l < 8; l++) words[l] = word[18 * l +: 18];
    write_check_words(words);
  endtask

  task automatic test_fault_paths();
    int wide = NUM_BANKS > 1 ? 2610 : 20;
    int narrow = NUM_BANKS > 1 ? 2600 : 10;
    int target;
    int disabled;
    int spare;
    int mark;
    int index;
    int fired;
    bit [143:0] word;
    bit [143:0] spare_word;
    bit enable;
    max_cycles = 2000000;
    random_tables();

    // A road that rw drops as a subset of a wider one, with words that no other pattern holds
    tables.pattern[wide] = tables.random_pattern(0);
    tables.pattern[narrow] = tables.pattern[wide];
    tables.pattern[narrow][18 * 7 +: 16] = tables.pattern[wide][18 * 7 +: 16] ^ 16'h0101;
    tables.marked[wide] = 1;
    tables.marked[narrow] = 1;
    do target = loaded_address(); while (target == wide || target == narrow || (NUM_BANKS > 1 && target < 512));
    do disabled = loaded_address(); while (disabled == wide || disabled == narrow || disabled == target);
    spare = zero_address();
    selftest_bring_up(mode0(7, 8'h0, 1, 1, 1, 1, 16, 0));
    traffic(4);
    wait_drained(50);

    // Copy upset in a don't-care bit of the narrow road's layer 0: rw keeps it
    mark = mon_seen.size();
    send_planted('{wide});
    index = road_word_at(narrow, mark);
    if (index < 0 || !mon_seen[index][12])
      sb.error($sformatf("setup: road %0d is not dropped as a subset of road %0d", narrow, wide));
    upset_copy_bit(narrow, 16);
    mark = mon_seen.size();
    send_planted('{wide});
    index = road_word_at(narrow, mark);
    if (index < 0 || mon_seen[index][12])
      sb.error($sformatf("copy upset of pattern %0d: its road is %0s", narrow, index < 0 ? "missing" : "still dropped"));
    else $display("copy upset of pattern %0d: its road is kept by rw, as the model has it", narrow);

    // Reload ends the upset
    set_run_quiet(0);
    wait_status_idle();
    reload_patterns('{narrow});
    resume_run();
    mark = mon_seen.size();
    send_planted('{wide});
    index = road_word_at(narrow, mark);
    if (index < 0 || !mon_seen[index][12]) sb.error($sformatf("road %0d not dropped again after the reload", narrow));

    // Bank upsets seen by check-pattern: a superstrip bit, an enable cleared, an enable set
    pause_run();
    check_words_from(tables.pattern[target]);
    expect_fired(target, 1, "before the upset");
    check_run(8'hFF, "target before the upset", fired);
    upset_pattern_bit(target, 18 * 3 + urange(0, 15));
    expect_fired(target, 0, "pattern upset, loaded words");
    check_run(8'hFF, "target after the upset, loaded words", fired);
    read_pattern_flops(target, word, enable);
    check_words_from(word);
    expect_fired(target, 1, "pattern upset, upset words");
    check_run(8'hFF, "target after the upset, upset words", fired);

    upset_enable(disabled);
    check_words_from(tables.pattern[disabled]);
    expect_fired(disabled, 0, "enable cleared");
    check_run(8'hFF, "enable cleared", fired);

    spare_word = tables.random_pattern(0);
    deposit_pattern(spare, spare_word, 1);
    check_words_from(spare_word);
    expect_fired(spare, 1, "enable set");
    check_run(8'hFF, "enable set", fired);
    $display("bank upsets of patterns %0d, %0d and %0d seen by check-pattern as the model has them", target, disabled,
             spare);

    // The upset pattern fires on seven layers in an event
    resume_run();
    mark = mon_seen.size();
    send_planted('{target});
    index = road_word_at(target, mark);
    if (index < 0 || index + 1 >= mon_seen.size() || mon_seen[index + 1][3])
      sb.error($sformatf("pattern upset: road %0d %0s", target, index < 0 ? "missing" : "fired on layer 3"));

    // Every upset reloaded, then events with noise
    set_run_quiet(0);
    wait_status_idle();
    reload_patterns('{target, disabled, spare});
    check_words_from(tables.pattern[target]);
    expect_fired(target, 1, "after the reload");
    check_run(8'hFF, "target after the reload", fired);
    resume_run();
    traffic(6);
    $display("fault paths: %0d upsets deposited", upsets_deposited);
  endtask

  // ------------------------------------------------------------------
  // Clean banks, duplicates, disabled addresses and partial ranges
  // ------------------------------------------------------------------
  // Nothing leaves the ports and no counter moves during a self-test, and the check-pattern
  // registers stay as written
  task automatic selftest_quiet_run(int first, int count, string name);
    bit [31:0] counts_before[COUNTERS];
    bit [31:0] counts_after[COUNTERS];
    bit [17:0] words[8];
    longint track_words = sb.track_words;
    longint mon_words = sb.mon_words;
    foreach (words[l]) words[l] = 18'($urandom);
    write_check_words(words);
    reg_write(`TAK_R_CHECK_CTRL, 32'h0000_005A);
    read_counters(counts_before);
    selftest_run(first, count, name);
    read_counters(counts_after);
    for (int k = 0; k < COUNTERS; k++)
      if (counts_after[k] != counts_before[k])
        sb.error($sformatf("%s: COUNTER%0d moved from %0d to %0d", name, k, counts_before[k], counts_after[k]));
    if (sb.track_words != track_words || sb.mon_words != mon_words)
      sb.error($sformatf("%s: %0d m_track and %0d m_mon words during the self-test", name, sb.track_words - track_words,
                         sb.mon_words - mon_words));
    for (int k = 0; k < 8; k++)
      expect_reg(12'(`TAK_R_CHECK_WORD0 + 4 * k), {14'h0, words[k]}, 32'hFFFF_FFFF, {name, ": CHECK_WORD"});
    expect_reg(`TAK_R_CHECK_CTRL, 32'h0000_005A, 32'hFFFF_FFFF, {name, ": CHECK_CTRL"});
    expect_reg(`TAK_R_CHECK_STATUS, 32'h0, 32'hFFFF_FFFF, {name, ": CHECK_STATUS"});
    expect_reg(`TAK_R_CHECK_RESULT, 32'h0, 32'hFFFF_FFFF, {name, ": CHECK_RESULT"});
  endtask

  task automatic expect_pass(string name);
    if (tak_model_selftest_total() != 0)
      sb.error($sformatf("%s: the model gives %0d records where the bank is clean", name, tak_model_selftest_total()));
  endtask

  task automatic test_selftest_clean();
    max_cycles = 3000000;
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(8);
    pause_run();
    selftest_quiet_run(0, built_patterns(), "whole range");
    expect_pass("whole range");
    for (int i = 0; i < 3; i++) begin
      int first = urange(0, built_patterns() - 1);
      selftest_run(first, urange(1, built_patterns() - first), $sformatf("range %0d", i));
      expect_pass($sformatf("range %0d", i));
    end
    resume_run();
    traffic(8);
    report_selftest_cycles();
  endtask

  // Groups of patterns with equal superstrips and different don't-care bits, among them groups
  // that reach outside the range, and patterns with don't-care bits alone
  task automatic test_selftest_duplicates();
    max_cycles = 3000000;
    selftest_tables(5, 0);
    for (int g = 0; g < 24; g++) begin
      bit [143:0] word = tables.random_pattern(0);
      int size = urange(2, 9);
      for (int i = 0; i < size; i++) begin
        int a = urange(0, PATTERNS - 1);
        tables.pattern[a] = word;
        for (int l = 0; l < 8; l++) tables.pattern[a][18 * l + 16 +: 2] = 2'($urandom_range(3));
        if (tables.pattern[a] == 0) tables.pattern[a][17] = 1'b1;
        tables.marked[a] = 1;
      end
    end
    for (int i = 0; i < 4; i++) begin
      int a = urange(0, PATTERNS - 1);
      tables.pattern[a] = 0;
      tables.pattern[a][18 * urange(0, 7) + 16 +: 2] = 2'(urange(1, 3));
      tables.marked[a] = 1;
    end
    selftest_bring_up();
    traffic(6);
    pause_run();
    selftest_quiet_run(0, built_patterns(), "duplicates, whole range");
    expect_pass("duplicates");
    for (int i = 0; i < 4; i++) begin
      int first = urange(0, built_patterns() - 2);
      selftest_run(first, urange(1, built_patterns() - first), $sformatf("duplicates, range %0d", i));
      expect_pass($sformatf("duplicates, range %0d", i));
    end
    resume_run();
    traffic(8);
    report_selftest_cycles();
  endtask

  // Half the addresses zero, with zero runs at both ends of the ranges, and an enable set by an
  // upset where the copy word is zero
  task automatic test_selftest_disabled();
    int first;
    int checked;
    int hidden;
    max_cycles = 3000000;
    selftest_tables(50, 5);
    first = urange(40, built_patterns() / 2);
    for (int a = first; a < first + 12; a++) tables.pattern[a] = 0;
    for (int a = built_patterns() - 9; a < built_patterns(); a++) tables.pattern[a] = 0;
    for (int a = 0; a < 5; a++) tables.pattern[a] = 0;
    if (NUM_BANKS > 1) tables.mark_used(PATTERNS, 30);
    selftest_bring_up();
    traffic(6);
    pause_run();
    selftest_run(0, built_patterns(), "half disabled");
    expect_pass("half disabled");
    selftest_run(first, 12, "zero range");
    if (tak_model_selftest_checks() != 0) sb.error("zero range: the model checks an address");
    selftest_run(first - 3, 20, "zero run inside");
    selftest_run(built_patterns() - 20, 20, "zero run at the end");

    // An enable set at a zero copy word goes unseen until a checked pattern has its superstrips
    hidden = zero_address();
    deposit_pattern(hidden, tables.random_pattern(0), 1);
    selftest_run(0, built_patterns(), "hidden enable");
    expect_pass("hidden enable");
    checked = loaded_address();
    deposit_pattern(hidden, {tables.pattern[checked][143:18], 2'b11, tables.pattern[checked][15:0]}, 1);
    selftest_run(0, built_patterns(), "hidden enable equal to a checked pattern");
    if (tak_model_selftest_total() == 0) sb.error("hidden enable: the model finds no record");
    set_run_quiet(0);
    reload_patterns('{hidden});
    selftest_run(0, built_patterns(), "after the reload");
    expect_pass("after the reload");
    resume_run();
    traffic(6);
    report_selftest_cycles();
  endtask

  // Ranges of every size from every start, including one address and the whole bank
  task automatic test_selftest_partial();
    int rounds = 24;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(10, 10);
    selftest_bring_up();
    traffic(4);
    pause_run();
    for (int i = 0; i < 4; i++) upset_pattern_bit(loaded_address(), 18 * urange(0, 7) + urange(0, 15));
    upset_copy_bit(loaded_address(), 18 * urange(0, 7) + urange(0, 15));
    for (int i = 0; i < rounds; i++) begin
      int first;
      int count;
      case (i % 6)
        0: begin
          first = urange(0, built_patterns() - 1);
          count = 1;
        end
        1: begin
          first = 0;
          count = urange(1, built_patterns());
        end
        2: begin
          count = urange(1, built_patterns());
          first = built_patterns() - count;
        end
        3: begin
          first = zero_address();
          count = 1;
        end
        4: begin
          first = loaded_address();
          count = 1;
        end
        default: begin
          first = urange(0, built_patterns() - 1);
          count = urange(1, built_patterns() - first);
        end
      endcase
      selftest_run(first, count, $sformatf("round %0d", i), chance(30));
    end
    load_tables(PATTERNS);
    selftest_run(0, built_patterns(), "after the reload");
    expect_pass("after the reload");
    resume_run();
    traffic(6);
    report_selftest_cycles();
  endtask

  // ------------------------------------------------------------------
  // Upsets
  // ------------------------------------------------------------------
  localparam int UPSET_PATTERN_SS = 0;
  localparam int UPSET_PATTERN_DC = 1;
  localparam int UPSET_ENABLE = 2;
  localparam int UPSET_COPY_SS = 3;
  localparam int UPSET_COPY_DC = 4;
  localparam int UPSET_COPY_ZERO = 5;
  localparam int UPSET_KINDS = 6;

  function automatic string upset_name(int kind);
    case (kind)
      UPSET_PATTERN_SS: return "pattern superstrip bit";
      UPSET_PATTERN_DC: return "pattern don't-care bit";
      UPSET_ENABLE: return "enable";
      UPSET_COPY_SS: return "copy superstrip bit";
      UPSET_COPY_DC: return "copy don't-care bit";
      default: return "copy word zeroed";
    endcase
  endfunction

  // An upset of a kind at a loaded address, or an enable at a zero one
  task automatic apply_upset(int kind, output int address);
    int layer = urange(0, 7);
    address = (kind == UPSET_ENABLE && chance(30)) ? zero_address() : loaded_address();
    case (kind)
      UPSET_PATTERN_SS: upset_pattern_bit(address, 18 * layer + urange(0, 15));
      UPSET_PATTERN_DC: upset_pattern_bit(address, 18 * layer + 16 + urange(0, 1));
      UPSET_ENABLE: upset_enable(address);
      UPSET_COPY_SS: upset_copy_bit(address, 18 * layer + urange(0, 15));
      UPSET_COPY_DC: upset_copy_bit(address, 18 * layer + 16 + urange(0, 1));
      default: deposit_copy(address, 144'h0);
    endcase
  endtask

  // Range around an address, or the whole bank
  task automatic range_around(int address, output int first, output int count);
    if (chance(40)) begin
      first = 0;
      count = built_patterns();
    end else begin
      first = urange(address > 40 ? address - 40 : 0, address);
      count = urange(address - first + 1, built_patterns() - first);
    end
  endtask

  task automatic test_selftest_upset_single();
    int rounds = 18;
    int seen[UPSET_KINDS];
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(4);
    pause_run();
    foreach (seen[k]) seen[k] = 0;
    for (int i = 0; i < rounds; i++) begin
      int kind = i % UPSET_KINDS;
      int address;
      int first;
      int count;
      string name;
      apply_upset(kind, address);
      name = $sformatf("round %0d, %0s at %0d", i, upset_name(kind), address);
      range_around(address, first, count);
      selftest_run(first, count, name, chance(25));
      if (tak_model_selftest_total() > 0) seen[kind]++;
      if ((kind == UPSET_PATTERN_DC || kind == UPSET_COPY_DC) && tak_model_selftest_total() != 0)
        sb.error($sformatf("%s: the model reports a don't-care upset", name));
      reload_patterns('{address});
      selftest_run(first, count, {name, ", reloaded"});
      expect_pass({name, ", reloaded"});
    end
    foreach (seen[k])
      $display("upsets of kind %0s gave records in %0d rounds", upset_name(k), seen[k]);
    if (seen[UPSET_PATTERN_SS] + seen[UPSET_ENABLE] + seen[UPSET_COPY_SS] == 0)
      sb.error("no upset gave a record, so the runs checked nothing");
    resume_run();
    traffic(6);
    report_selftest_cycles();
  endtask

  // The example of the interface specification, with the record values it gives, in a bank of
  // its own
  task automatic selftest_example();
    bit [143:0] s_word = tables.random_pattern(0);
    bit [143:0] t_word = tables.random_pattern(0);
    bit [143:0] word;
    bit [31:0] expected[3] = '{32'h820F_A064, 32'h820F_A066, 32'h8100_0067};
    bit accepted;
    bit [31:0] status;
    tables.pattern[100] = s_word;
    tables.pattern[101] = 0;
    tables.pattern[102] = s_word;
    tables.pattern[102][18 * 2 + 16 +: 2] = 2'b10;
    tables.pattern[103] = t_word;
    tables.pattern[250] = s_word;
    tables.pattern[250][18 * 5 +: 16] = s_word[18 * 5 +: 16] ^ 16'h0040;
    tables.pattern[250][18 * 5 + 16 +: 2] = 2'b01;
    for (int a = 0; a < PATTERNS; a++)
      if (a != 100 && a != 102 && a != 103 && a != 250 && tables.pattern[a][143:0] != 0) begin
        bit same_s = 1;
        bit same_t = 1;
        for (int l = 0; l < 8; l++) begin
          if (tables.pattern[a][18 * l +: 16] != s_word[18 * l +: 16]) same_s = 0;
          if (tables.pattern[a][18 * l +: 16] != t_word[18 * l +: 16]) same_t = 0;
        end
        if (same_s || same_t) tables.pattern[a] = 0;
      end
    foreach (tables.pattern[a]) if (a == 100 || a == 101 || a == 102 || a == 103 || a == 250) tables.marked[a] = 1;
    load_tables(PATTERNS);

    word = t_word;
    word[18 * 6 + 9] = ~word[18 * 6 + 9];
    deposit_pattern(103, word, 1);
    deposit_pattern(250, {tables.pattern[250][143:108], s_word[107:90], tables.pattern[250][89:0]}, 1);
    selftest_start(100, 4, accepted, "example");
    for (int i = 0; i < 3; i++)
      if (tak_model_selftest_record_word(i) != expected[i])
        sb.error($sformatf("example: the model's record %0d is %08x, the specification gives %08x", i,
                           tak_model_selftest_record_word(i), expected[i]));
    selftest_wait(status, "example");
    if (status != 32'h0002_0068) sb.error($sformatf("example: SELFTEST_STATUS %08x, expected 00020068", status));
    expect_reg(SELFTEST_ERRORS, 32'd3, 32'hFFFF_FFFF, "example: SELFTEST_ERRORS");
    selftest_conclude(status, "example");
    reload_patterns('{103, 250});
  endtask

  task automatic test_selftest_upset_multiple();
    int rounds = 8;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(4);
    pause_run();
    selftest_example();
    for (int i = 0; i < rounds; i++) begin
      int addresses[$];
      int count = urange(2, 8);
      for (int u = 0; u < count; u++) begin
        int address;
        apply_upset(urange(0, UPSET_KINDS - 1), address);
        addresses.push_back(address);
      end
      selftest_run(0, built_patterns(), $sformatf("round %0d, %0d upsets", i, count), chance(40));
      addresses.sort();
      reload_patterns(addresses.unique());
      selftest_run(0, built_patterns(), $sformatf("round %0d, reloaded", i));
      expect_pass($sformatf("round %0d, reloaded", i));
    end
    resume_run();
    traffic(6);
    report_selftest_cycles();
  endtask

  // ------------------------------------------------------------------
  // Record FIFO, lost and the saturating count
  // ------------------------------------------------------------------
  // Patterns whose bank words equal those of a group of checked patterns, with copy words that
  // differ, give one record for every pair
  task automatic test_selftest_lost();
    int base = NUM_BANKS > 1 ? 1000 : 200;
    bit [143:0] word;
    max_cycles = 3000000;
    selftest_tables(5, 0);
    word = tables.random_pattern(0);
    for (int a = base; a < base + 12; a++) begin
      tables.pattern[a] = word;
      tables.marked[a] = 1;
    end
    selftest_bring_up();
    traffic(4);
    pause_run();
    for (int a = base + 6; a < base + 12; a++) upset_copy_bit(a, 18 * urange(0, 7) + urange(0, 15));

    // 6 checks of 6 records each, plus the 6 upset copies checked alone: 42 records
    selftest_run(base, 12, "no reads while busy");
    if (tak_model_selftest_total() <= SELFTEST_FIFO_DEPTH)
      sb.error($sformatf("the model gives only %0d records, so the FIFO never fills", tak_model_selftest_total()));
    for (int round = 0; round < 6; round++) begin
      selftest_reader_gap = round * 8;
      selftest_run(base, 12, $sformatf("reads every %0d cycles while busy", round * 8), 1);
    end
    selftest_reader_gap = 20;

    // Records left unread are emptied by the next accepted start
    begin
      bit accepted;
      bit [31:0] status;
      selftest_start(base, 12, accepted, "records left");
      selftest_wait(status, "records left");
      selftest_judge(status, "records left");
      selftest_start(base, 1, accepted, "start over unread records");
      selftest_wait(status, "start over unread records");
      selftest_conclude(status, "start over unread records");
    end
    reload_patterns('{base + 6, base + 7, base + 8, base + 9, base + 10, base + 11});
    selftest_run(base, 12, "reloaded");
    expect_pass("reloaded");
    resume_run();
    traffic(4);
    report_selftest_cycles();
  endtask

  // 256 checked addresses, each firing 256 patterns whose copy words are zero, give 65,536
  // records, one more than the count holds
  task automatic test_selftest_saturate();
    bit [143:0] word;
    max_cycles = 8000000;
    selftest_tables(0, 0);
    word = tables.random_pattern(0);
    for (int a = 0; a < PATTERNS; a++) begin
      tables.pattern[a] = a < 512 ? word : 0;
      tables.marked[a] = a < 512;
    end
    selftest_bring_up();
    pause_run();
    for (int a = 1; a < 512; a += 2) deposit_copy(a, 144'h0);
    selftest_run(0, 512, "saturation");
    if (tak_model_selftest_total() != 65536)
      sb.error($sformatf("saturation: the model gives %0d records, 65536 planned", tak_model_selftest_total()));
    expect_reg(SELFTEST_ERRORS, 32'h0000_FFFF, 32'hFFFF_FFFF, "saturation: SELFTEST_ERRORS");
    load_tables(PATTERNS);
    selftest_run(0, 16, "reloaded");
    expect_pass("reloaded");
    report_selftest_cycles();
  endtask

  // ------------------------------------------------------------------
  // Events around the self-test
  // ------------------------------------------------------------------
  // Events of both parities before, runs with an odd and an even number of checks, a run with
  // records (SELFTEST_ERR in later end-event words and irq), a commit written during a run, and
  // events after, every one against the model
  task automatic test_selftest_events();
    int rounds = 8;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(5, 10);
    selftest_bring_up();
    reg_write(`TAK_R_IRQ_MASK, 32'h1 << SELFTEST_ERR);
    for (int round = 0; round < rounds; round++) begin
      int first = urange(0, built_patterns() - 1);
      int count = urange(1, built_patterns() - first);
      int address = -1;
      string name = $sformatf("round %0d", round);
      traffic(round % 2 + urange(0, 2) * 2 + 1);
      pause_run();
      if (round % 3 == 2) begin
        apply_upset(chance(50) ? UPSET_PATTERN_SS : UPSET_COPY_SS, address);
        first = 0;
        count = built_patterns();
      end
      if (round == 3) begin
        bit accepted;
        bit [31:0] status;
        bit [31:0] value;
        selftest_start(0, built_patterns(), accepted, "commit during the self-test");
        commit(random_mode0(), random_mode1(), 0, 0);
        reg_read(`TAK_R_STATUS, value);
        if (!value[1]) sb.error($sformatf("STATUS %08x: the commit written during the self-test is not pending", value));
        selftest_wait(status, "commit during the self-test");
        selftest_conclude(status, "commit during the self-test");
        reg_read(`TAK_R_STATUS, value);
        if (!value[1]) sb.error($sformatf("STATUS %08x: the commit was taken without an event", value));
      end else selftest_run(first, count, name);
      $display("%s: %0d checked addresses after %0d events", name, tak_model_selftest_checks(), next_tag);
      clocks(2);
      if (irq !== 1'(tak_model_irq()))
        sb.error($sformatf("%s: irq %0d, model %0d, IRQ_MASK SELFTEST_ERR", name, irq, tak_model_irq()));
      if (address >= 0) begin
        if (tak_model_selftest_total() > 0 && irq !== 1'b1) sb.error($sformatf("%s: irq low after records", name));
        reload_patterns('{address});
        selftest_run(0, built_patterns(), {name, ", reloaded"});
        expect_pass({name, ", reloaded"});
      end
      if (round == 4) reg_write(`TAK_R_STICKY, 32'h1 << SELFTEST_ERR);
      resume_run();
    end
    traffic(8);
    reg_write(`TAK_R_IRQ_MASK, 32'h0);
    report_selftest_cycles();
  endtask

  // ------------------------------------------------------------------
  // Port reset and the copy walk
  // ------------------------------------------------------------------
  // Start of a port reset of a given length, and the cycle of its first edge with rst_n high
  task automatic reset_and_release(int length, output longint first);
    reset_request = length;
    do @(negedge clk); while (rst_n);
    do @(negedge clk); while (!rst_n);
    first = reset_release_cycle;
  endtask

  // STATUS[6] until it clears, against the walk length of N to N + 4 cycles from the first edge.
  // A status read shows the state of the cycle before it is taken.
  task automatic watch_walk(longint first, string name);
    bit [31:0] value;
    longint accepted;
    longint set_last = -1;
    longint clear_first = -1;
    do begin
      read_at(`TAK_R_STATUS, value, accepted);
      if (value[STATUS_WALK]) set_last = accepted;
      else clear_first = accepted;
      if (value[STATUS_WALK] && accepted > first + built_patterns() + WALK_SPREAD + 1)
        sb.error($sformatf("%s: STATUS %08x read at cycle %0d, the walk still busy %0d cycles after the reset", name,
                           value, accepted, accepted - first));
    end while (value[STATUS_WALK] && accepted < first + 4 * built_patterns());
    if (clear_first >= 0 && clear_first < first + built_patterns())
      sb.error($sformatf("%s: the copy walk ended by cycle %0d, %0d cycles after the reset, before N = %0d", name,
                         clear_first, clear_first - first, built_patterns()));
    $display("%s: STATUS[6] set at %0d and clear at %0d cycles after the reset", name, set_last - first,
             clear_first - first);
  endtask

  // Junk in every copy word that the next load leaves alone, so that only the walk can clear it
  task automatic copy_junk();
    for (int a = 0; a < PATTERNS; a++)
      if (tables.pattern[a] == 0 || !tables.marked[a]) deposit_copy(a, {$urandom, $urandom, $urandom, $urandom, 16'($urandom)});
  endtask

  // Review case 24: the copy of never-loaded addresses must read zero after the port reset
  task automatic test_selftest_port_reset_partial();
    int loaded = NUM_BANKS > 1 ? 400 : 300;
    longint first;
    max_cycles = 6000000;
    random_tables();
    selftest_bank(0, 5);
    for (int a = 0; a < PATTERNS; a++) tables.marked[a] = 0;
    for (int i = 0; i < loaded; i++) tables.marked[urange(0, PATTERNS - 1)] = 1;
    for (int a = 0; a < PATTERNS; a++) if (!tables.marked[a]) tables.pattern[a] = 0;

    // From the random contents that the simulator gives the RAM at power-up
    selftest_bring_up();
    traffic(4);
    pause_run();
    selftest_run(0, built_patterns(), "whole range after the power-up reset");
    expect_pass("whole range after the power-up reset");

    for (int round = 0; round < 3; round++) begin
      copy_junk();
      for (int a = 0; a < PATTERNS; a++) begin
        tables.marked[a] = chance(60);
        if (!tables.marked[a]) tables.pattern[a] = 0;
        else if (tables.pattern[a] == 0) tables.pattern[a] = tables.random_pattern(20);
      end
      reset_and_release(urange(1, 12), first);
      if (round == 2) begin
        // A second reset in the middle of the walk starts it again from address 0, so junk put
        // behind the first walk must go too
        clocks(urange(40, built_patterns() / 2));
        for (int a = 0; a < 8; a++)
          if (tables.pattern[a] == 0) deposit_copy(a, {$urandom, $urandom, $urandom, $urandom, 16'($urandom)});
        reset_and_release(urange(1, 4), first);
      end
      watch_walk(first, $sformatf("round %0d", round));
      load_tables(PATTERNS);
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
      selftest_run(0, built_patterns(), $sformatf("round %0d, whole range after a partial load", round));
      expect_pass($sformatf("round %0d", round));
      resume_run();
      traffic(3);
      pause_run();
    end
    resume_run();
    report_selftest_cycles();
  endtask

  // The walk, the loads and starts it holds off, events during it, a flush during it and a port
  // reset during it
  task automatic test_selftest_copy_walk();
    longint first;
    bit [31:0] value;
    bit accepted;
    max_cycles = 3000000;
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(4);
    wait_drained(50);
    for (int round = 0; round < 4; round++) begin
      load_beat_t beats[$];
      reset_and_release(round == 0 ? 1 : urange(2, 10), first);
      tak_model_selftest_hold(1);

      // A load offered from the first cycle waits for the walk
      load_first_accept = -1;
      tables.pack_all(beats, PATTERNS);
      foreach (beats[i]) load_queue.push_back(beats[i]);
      selftest_start(0, built_patterns(), accepted, "start during the walk");
      reg_write(`TAK_R_CHECK_CTRL, 32'h1FF);
      reg_read(`TAK_R_CHECK_STATUS, value);
      if (!value[18] || value[16]) sb.error($sformatf("CHECK_STATUS %08x after a check start during the walk", value));
      if (round == 1) begin
        // Events are not held by the walk, and with every pattern disabled they fire nothing
        bit [7:0] tag = next_tag;
        set_run(1);
        send_next(gen.random_event(next_tag, 0, 16'h0));
        wait_drained(50);
        if (sb.first_out[tag] < 0 || sb.first_out[tag] >= first + built_patterns())
          sb.error($sformatf("the event sent during the walk left its first word %0d cycles after the reset",
                             sb.first_out[tag] - first));
        set_run_quiet(0);
      end
      if (round == 2) begin
        reg_write(`TAK_R_CTRL, 32'h2);
        wait_flush_done();
      end
      if (round == 3) begin
        clocks(urange(10, built_patterns() / 2));
        reset_and_release(urange(1, 4), first);
      end
      watch_walk(first, $sformatf("round %0d", round));
      tak_model_selftest_hold(0);
      while (load_first_accept < 0) @(posedge clk);
      if (load_first_accept < first + built_patterns())
        sb.error($sformatf("round %0d: s_load took its first beat %0d cycles after the reset, before the walk ended",
                           round, load_first_accept - first));
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
      wait_status_idle();
      selftest_run(0, built_patterns(), $sformatf("round %0d, after the walk", round));
      expect_pass($sformatf("round %0d, after the walk", round));
      resume_run();
      traffic(3);
      wait_drained(50);
    end
    resume_run();
  endtask

  // A port reset in the middle of a run, with SELFTEST_STATUS read and a start written in the
  // first cycles after it
  task automatic test_selftest_reset_mid();
    int rounds = 6;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    check_reset_ports = 1;
    selftest_tables(5, 10);
    selftest_bring_up();
    for (int round = 0; round < rounds; round++) begin
      bit accepted;
      int read_id;
      int write_id;
      int status_id;
      int length = round == 0 ? 1 : urange(1, 12);
      traffic(3);
      pause_run();
      if (round % 2 == 1) upset_pattern_bit(loaded_address(), urange(0, 15));
      selftest_start(0, built_patterns(), accepted, $sformatf("round %0d", round));
      clocks(urange(4, 16 * (round + 1) * 8));
      begin
        bit [31:0] prior;
        longint prior_accepted;
        read_at(SELFTEST_STATUS, prior, prior_accepted);
        if (prior[SELFTEST_BUSY]) cover_hit("port reset during a run");
      end
      $display("round %0d: port reset of %0d cycles at cycle %0d, %0d cycles into the self-test", round, length, cycle,
               cycle - selftest_effect);
      reset_request = length;
      do @(negedge clk); while (rst_n);
      tak_model_selftest_hold(1);
      read_id = axi_submit(0, SELFTEST_STATUS, 0);
      write_id = axi_submit(1, SELFTEST_CTRL, selftest_word(0, built_patterns()));
      status_id = axi_submit(0, SELFTEST_STATUS, 0);
      do @(negedge clk); while (!rst_n);
      axi_wait(status_id);
      if (axi_accept_cycle[read_id] != reset_release_cycle)
        sb.error($sformatf("round %0d: SELFTEST_STATUS read taken %0d cycles after the reset", round,
                           axi_accept_cycle[read_id] - reset_release_cycle));
      if (axi_result[read_id] != 0)
        sb.error($sformatf("round %0d: SELFTEST_STATUS %08x in the first cycle after the reset", round,
                           axi_result[read_id]));
      if (axi_result[status_id] != (32'h1 << SELFTEST_REFUSED))
        sb.error($sformatf("round %0d: SELFTEST_STATUS %08x after a start during the walk", round,
                           axi_result[status_id]));
      expect_reg(SELFTEST_ERRORS, 32'h0, 32'hFFFF_FFFF, "SELFTEST_ERRORS after the reset");
      expect_reg(SELFTEST_RECORD, 32'h0, 32'hFFFF_FFFF, "SELFTEST_RECORD after the reset");
      expect_reg(SELFTEST_CTRL, 32'h0, 32'hFFFF_FFFF, "SELFTEST_CTRL after the reset");
      watch_walk(reset_release_cycle, $sformatf("round %0d", round));
      tak_model_selftest_hold(0);
      load_tables(PATTERNS);
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
      selftest_run(0, built_patterns(), $sformatf("round %0d, after the reset", round));
      expect_pass($sformatf("round %0d, after the reset", round));
      resume_run();
    end
    traffic(6);
    report_selftest_cycles();
  endtask

  // ------------------------------------------------------------------
  // Starts at the edges of the range, and refused starts after a pass
  // ------------------------------------------------------------------
  // Review case 25. A run with records left unread comes first, so that a refused start must leave
  // the count, lost and the records as they are.
  task automatic test_selftest_range_edges();
    int n = built_patterns();
    int firsts[$] = '{0, n - 1, n - 5, n - 5, 0, 0, n, n + 1, 4095, 4095, 0, 100, 0};
    int counts[$] = '{n, 1, 5, 6, n + 1, 0, 1, 1, 1, 8191, 4096, n - 100, 8191};
    bit [31:0] kept_status;
    bit [31:0] value;
    int last = -1;
    max_cycles = 3000000;
    selftest_tables(5, 10);
    for (int a = n - 5; a < n; a++) begin
      tables.pattern[a] = tables.random_pattern(10);
      tables.marked[a] = 1;
    end
    selftest_bring_up();
    traffic(4);
    pause_run();
    upset_pattern_bit(n - 1, urange(0, 15));
    upset_copy_bit(n - 2, 18 + urange(0, 15));
    foreach (firsts[i]) begin
      bit accepted;
      bit [31:0] status;
      string name = $sformatf("start at %0d with count %0d", firsts[i], counts[i]);
      bit must_accept = counts[i] >= 1 && firsts[i] + counts[i] <= n;
      // The first address field has 12 bits, so the full build cannot name address N
      if (firsts[i] > 4095) continue;
      selftest_start(firsts[i], counts[i], accepted, name);
      if (accepted != must_accept)
        sb.error($sformatf("%s: the model %0s it", name, accepted ? "accepts" : "refuses"));
      if (accepted) begin
        selftest_wait(status, name);
        if (firsts[i] + counts[i] == n && tak_model_selftest_total() == 0)
          sb.error($sformatf("%s: no record from the upsets at the last two addresses", name));
        // The records of the run stay unread for the refused starts that follow
        selftest_judge(status, name);
        $display("%s: accepted, %0d records, SELFTEST_STATUS %08x", name, tak_model_selftest_total(), status);
        last = i;
      end else begin
        expect_reg(SELFTEST_ERRORS, tak_model_reg_read({20'h0, SELFTEST_ERRORS}), 32'hFFFF_FFFF,
                   {name, ": SELFTEST_ERRORS"});
        expect_reg(SELFTEST_CTRL, tak_model_reg_read({20'h0, SELFTEST_CTRL}), 32'hFFFF_FFFF,
                   {name, ": SELFTEST_CTRL"});
        $display("%s: refused", name);
      end
    end
    reg_read(SELFTEST_STATUS, kept_status);
    if (kept_status != tak_model_reg_read({20'h0, SELFTEST_STATUS}))
      sb.error($sformatf("SELFTEST_STATUS %08x after the refused starts, model %08x", kept_status,
                         tak_model_reg_read({20'h0, SELFTEST_STATUS})));
    selftest_drain("records after the refused starts");
    reload_patterns('{n - 1, n - 2});
    selftest_run(n - 5, 5, "range ending at N, reloaded");
    expect_pass("range ending at N, reloaded");
    resume_run();
    traffic(4);
  endtask

  // Review case 26: a refused start after a pass, with SELFTEST_STATUS read in the cycle the start
  // takes effect and in the cycle after it
  task automatic test_selftest_refused_after_pass();
    int reasons = 3;
    int next_cycle = 0;
    max_cycles = 3000000;
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(4);
    pause_run();
    for (int round = 0; round < 4 * reasons; round++) begin
      int reason = round % reasons;
      int lag = round / reasons;
      int address = loaded_address();
      bit [31:0] value;
      longint write_cycle;
      longint read_cycle;
      longint response;
      bit [31:0] passed;
      load_beat_t beats[$];
      selftest_run(0, built_patterns(), $sformatf("round %0d", round));
      expect_pass($sformatf("round %0d", round));
      passed = tak_model_reg_read({20'h0, SELFTEST_STATUS});

      // Open packet, run set, or a count of 0
      tables.pack_patterns(beats, address, 1);
      if (reason == 0) begin
        load_queue.push_back(beats[0]);
        while (load_queue.size() > 0 || load_valid) @(posedge clk);
        expect_reg(`TAK_R_STATUS, 32'h8, 32'h8, "STATUS load packet open");
      end
      if (reason == 1) set_run(1);
      write_and_read(SELFTEST_CTRL, selftest_word(0, reason == 2 ? 0 : built_patterns()), SELFTEST_STATUS, lag,
                     value, write_cycle, read_cycle, response);
      if (read_cycle == response + 1) next_cycle++;
      if (read_cycle >= response && value != tak_model_reg_read({20'h0, SELFTEST_STATUS}))
        sb.error($sformatf("round %0d: SELFTEST_STATUS read %0d cycles after the refused start took effect gives %08x, model %08x",
                           round, read_cycle - response, value, tak_model_reg_read({20'h0, SELFTEST_STATUS})));
      if (read_cycle < response && value != passed)
        sb.error($sformatf("round %0d: SELFTEST_STATUS read before the refused start took effect gives %08x, expected %08x",
                           round, value, passed));
      if (read_cycle >= response && (value[SELFTEST_DONE] || value[SELFTEST_PASS] || !value[SELFTEST_REFUSED]))
        sb.error($sformatf("round %0d: SELFTEST_STATUS %08x still shows the pass after a refused start", round, value));
      $display("round %0d: SELFTEST_STATUS read %0d cycles after the refused start took effect gives %08x", round,
               read_cycle - response, value);
      if (reason == 0) begin
        beats.delete(0);
        foreach (beats[i]) load_queue.push_back(beats[i]);
        while (load_queue.size() > 0 || load_valid) @(posedge clk);
      end
      if (reason == 1) set_run_quiet(0);
      wait_status_idle();
    end
    if (next_cycle == 0) sb.error("no SELFTEST_STATUS read was taken in the cycle after the refused start took effect");
    resume_run();
    traffic(4);
  endtask

  // ------------------------------------------------------------------
  // Aborts by flush and by run
  // ------------------------------------------------------------------
  // A CTRL write queued to take effect a given number of cycles after the start did. The master
  // takes a write two cycles after the previous response at the earliest, so the shortest delay
  // is about four cycles.
  bit [31:0] abort_data;

  task automatic abort_at(longint delay, bit [31:0] data, output longint effect);
    int id;
    longint latency = 4;
    abort_data = data;
    while (cycle + latency < selftest_effect + delay) @(posedge clk);
    id = axi_submit(1, `TAK_R_CTRL, data);
    axi_wait(id);
    effect = response_cycle;
  endtask

  // After an abort: busy clear within 16 cycles, a flush done only once the self-test has ended,
  // and the outcome against the model
  task automatic abort_conclude(longint effect, bit flush, string name);
    string abort_kind = abort_data[1:0] == 2'b11 ? "abort by flush and run" : flush ? "abort by flush" : "abort by run";
    bit [31:0] status;
    bit [31:0] overall;
    longint accepted;
    while (cycle < effect + ABORT_LIMIT + 1) begin
      read_at(`TAK_R_STATUS, overall, accepted);
      if (flush && !overall[2] && overall[STATUS_SELFTEST])
        sb.error($sformatf("%s: STATUS %08x at cycle %0d, flush done while the self-test is busy", name, overall,
                           accepted));
    end
    read_at(SELFTEST_STATUS, status, accepted);
    if (status[SELFTEST_BUSY])
      sb.error($sformatf("%s: SELFTEST_STATUS %08x read %0d cycles after the abort took effect", name, status,
                         accepted - effect));
    selftest_wait(status, name);
    if (flush) wait_flush_done();
    cover_hit(abort_kind);
    if (status[SELFTEST_DONE]) cover_hit("abort write after the range finished");
    selftest_conclude(status, name);
  endtask

  // A bank in which the checks of the range fire duplicates, and upsets that give records of
  // both kinds. They are reloaded before any event, because an event that fires a pattern whose
  // copy disagrees would fetch hits by a word the bank did not match.
  function automatic void sweep_bank(int base);
    bit [143:0] word = tables.random_pattern(0);
    bit [143:0] other = tables.random_pattern(0);
    for (int a = base; a < base + 12; a++) begin
      tables.pattern[a] = (a % 4 == 3) ? other : word;
      for (int l = 0; l < 8; l++) tables.pattern[a][18 * l + 16 +: 2] = 2'($urandom_range(3));
      tables.marked[a] = 1;
    end
    tables.pattern[base + 1] = 0;
    tables.pattern[base + 6] = 0;
  endfunction

  task automatic sweep_upsets(int base);
    deposit_copy(base + 4, 144'h0);
    upset_copy_bit(base + 10, 18 * 5 + 3);
    upset_enable(base + 5);
  endtask

  // Review case 27: a flush at every cycle of the first checks of a run
  task automatic test_selftest_flush_sweep();
    int base = NUM_BANKS > 1 ? 700 : 300;
    int span = 160;
    int step = 1;
    int outcomes[int];
    longint shortest = -1;
    max_cycles = 12000000;
    void'($value$plusargs("span=%d", span));
    void'($value$plusargs("step=%d", step));
    selftest_tables(5, 5);
    sweep_bank(base);
    selftest_bring_up();
    traffic(3);
    pause_run();
    for (int delay = 3; delay < span; delay += step) begin
      bit accepted;
      longint effect;
      string name;
      sweep_upsets(base);
      selftest_start(base, 12, accepted, "flush sweep", 0);
      abort_at(delay, 32'h2, effect);
      if (delay % 7 == 0) reg_write(`TAK_R_CTRL, 32'h2);
      if (shortest < 0 || effect - selftest_effect < shortest) shortest = effect - selftest_effect;
      name = $sformatf("flush %0d cycles after the start", effect - selftest_effect);
      abort_conclude(effect, 1, name);
      outcomes[selftest_current]++;

      // Events after it, some on the checked superstrips, against the model
      reload_patterns('{base + 4, base + 5, base + 10});
      resume_run();
      send_planted('{base, base + 3});
      traffic(1);
      pause_run();
    end
    foreach (outcomes[a]) $display("flush sweep: %0d aborts left the current address at %0d", outcomes[a], a);
    $display("flush sweep: the shortest delay from the start to the flush was %0d cycles", shortest);
    if (outcomes.num() < 3) sb.error("flush sweep: the aborts fell on fewer than three addresses");
    sweep_upsets(base);
    selftest_run(base, 12, "whole range");
    reload_patterns('{base + 4, base + 5, base + 10});
    selftest_run(base, 12, "reloaded");
    expect_pass("reloaded");
    resume_run();
    traffic(4);
  endtask

  // Review case 28: run set at points swept across a whole-bank run, each followed at once by
  // rate-case traffic. The input FIFOs must take it with no backpressure and every event must
  // match the model.
  task automatic test_selftest_run_sweep();
    int rounds = 16;
    int events = 12;
    longint span;
    int outcomes[int];
    max_cycles = 20000000;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("events=%d", events));
    rate_tables(0);
    bring_up(PATTERNS, mode0(8, 8'h0, 1, 0, 1, 1, 16, 6), mode1(16'h0, 256), 1024);
    send_next(rate_event(next_tag, 0, 0));
    wait_drained(50);

    // One whole run first, for the length of the sweep
    pause_run();
    selftest_run(0, built_patterns(), "whole range");
    span = selftest_end_cycle - selftest_effect;
    for (int round = 0; round < rounds; round++) begin
      bit accepted;
      longint effect;
      longint start;
      longint delay = round < 8 ? 3 + round : 3 + longint'(real'(span) * real'(round - 7) / real'(rounds - 7));
      pause_run();
      selftest_start(0, built_patterns(), accepted, $sformatf("round %0d", round), 0);
      abort_at(delay, 32'h1, effect);
      start = effect + 1;
      count_backpressure = 1;
      hit_backpressure = 0;
      for (int i = 0; i < events; i++) begin
        real u = real'($urandom) / 4294967296.0;
        send_next(rate_event(next_tag, 0, urange(0, 3)), start);
        start += longint'(-900.0 * $ln(1.0 - u));
      end
      abort_conclude(effect, 0, $sformatf("round %0d, run set %0d cycles after the start", round,
                                          effect - selftest_effect));
      outcomes[selftest_current]++;
      wait_drained(200);
      count_backpressure = 0;
      if (hit_backpressure != 0)
        sb.error($sformatf("round %0d: s_hit tready low with a word waiting in %0d lane-cycles", round,
                           hit_backpressure));
    end
    $display("run sweep: %0d rounds over a run of %0d cycles, %0d different current addresses after the aborts",
             rounds, span, outcomes.num());
  endtask

  // ------------------------------------------------------------------
  // Other requests that meet the self-test
  // ------------------------------------------------------------------
  task automatic test_selftest_meets();
    bit accepted;
    bit [31:0] status;
    bit [31:0] value;
    int fired;
    bit [17:0] words[8];
    longint effect;
    int upset;
    max_cycles = 4000000;
    selftest_tables(5, 30);
    share_layer0_superstrip();
    selftest_bring_up();
    traffic(4);
    pause_run();
    upset = loaded_address();
    upset_pattern_bit(upset, 18 + urange(0, 15));

    // Start while a check that fires every pattern is busy: refused, and the check goes on
    words = '{default: 18'h0};
    words[0] = {2'b0, CHECK_SS};
    write_check_words(words);
    tak_model_selftest_hold(1);
    reg_write(`TAK_R_CHECK_CTRL, 32'h101);
    selftest_start(0, built_patterns(), accepted, "start while check-pattern is busy");
    tak_model_selftest_hold(0);
    wait_check_idle(value);
    if (value[18:16] != 3'b010) sb.error($sformatf("CHECK_STATUS %08x after the check that a self-test start met", value));
    reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);

    // Check-pattern start, start, field write and record reads while the self-test is busy
    selftest_start(0, built_patterns(), accepted, "whole range");
    reg_write(`TAK_R_CHECK_CTRL, 32'h1FF);
    reg_read(`TAK_R_CHECK_STATUS, value);
    if (!value[18] || value[16]) sb.error($sformatf("CHECK_STATUS %08x after a check start during the self-test", value));
    reg_write(SELFTEST_CTRL, {3'b0, 13'd5, 4'h0, 12'd7});
    expect_reg(SELFTEST_CTRL, {3'b0, 13'd5, 4'h0, 12'd7}, 32'hFFFF_FFFF, "SELFTEST_CTRL written while busy");
    begin
      bit refused_accept;
      selftest_start(3, 4, refused_accept, "start while busy");
    end
    for (int i = 0; i < 3; i++) begin
      bit [31:0] record;
      selftest_read_record(record);
    end
    selftest_wait(status, "whole range with meets");
    if (!status[SELFTEST_REFUSED]) sb.error($sformatf("SELFTEST_STATUS %08x: refused lost when the run ended", status));
    selftest_conclude(status, "whole range with meets");
    check_words_of(loaded_address(), words);
    write_check_words(words);
    check_run(8'hFF, "check after the self-test", fired);

    // Byte strobes: the start bit acts only with byte 3 strobed, and a start takes the fields
    // that the write leaves as they were
    partial_write(SELFTEST_CTRL, selftest_word(9, 3), 4'b0111, SELFTEST_CTRL, {3'b0, 13'd3, 4'h0, 12'd9});
    expect_reg(SELFTEST_CTRL, {3'b0, 13'd3, 4'h0, 12'd9}, 32'hFFFF_FFFF, "SELFTEST_CTRL after a write without byte 3");
    reg_read(SELFTEST_STATUS, value);
    if (value[SELFTEST_BUSY]) sb.error($sformatf("SELFTEST_STATUS %08x: a write without byte 3 started a run", value));
    selftest_first = 9;
    selftest_count = 3;
    selftest_current = 9;
    selftest_newest_record_cycle = -1;
    partial_write(SELFTEST_CTRL, 32'h8000_0000, 4'b1000, SELFTEST_CTRL, selftest_word(9, 3));
    selftest_effect = response_cycle;
    selftest_wait(status, "start by byte 3 alone");
    selftest_conclude(status, "start by byte 3 alone");

    // A load packet offered while busy waits until the run ends
    begin
      load_beat_t beats[$];
      longint ended;
      tables.pack_patterns(beats, loaded_address(), 1);
      selftest_start(0, built_patterns(), accepted, "load during the self-test");
      load_first_accept = -1;
      foreach (beats[i]) load_queue.push_back(beats[i]);
      selftest_wait(status, "load during the self-test");
      ended = selftest_end_cycle;
      while (load_queue.size() > 0 || load_valid) @(posedge clk);
      $display("load during the self-test: header taken %0d cycles after the start took effect, busy seen clear after %0d",
               load_first_accept - selftest_effect, ended - selftest_effect);
      if (load_first_accept < ended - 8)
        sb.error($sformatf("load header taken at cycle %0d while the self-test was busy until about %0d",
                           load_first_accept, ended));
      selftest_conclude(status, "load during the self-test");
    end

    // Flush and run by one write: one abort, and the flush goes on
    selftest_start(0, built_patterns(), accepted, "flush and run together");
    abort_at(200, 32'h3, effect);
    abort_conclude(effect, 1, "flush and run together");
    set_run_quiet(0);
    wait_status_idle();

    // W1C of SELFTEST_ERR, then a run with records sets it again
    reg_write(`TAK_R_STICKY, 32'h1 << SELFTEST_ERR);
    selftest_run(0, built_patterns(), "after the meets");
    reload_patterns('{upset});
    resume_run();
    traffic(4);
  endtask

  // A start 0 to 7 cycles after a one-pattern packet, with a STATUS read taken 0 to 3 cycles after
  // the write. A read taken in the cycle before the write takes effect shows the state the start is
  // judged on, so the start must be refused exactly when that read shows the datapath busy or a
  // packet open. A run that is accepted must pass over the pattern just written and its
  // neighbours. The model cannot tell when the pattern write leaves the bank tree, so it is held
  // to refuse these starts and the outcome is judged here.
  task automatic test_selftest_after_load();
    int judged = 0;
    int busy_seen = 0;
    int taken = 0;
    max_cycles = 2000000;
    selftest_tables(5, 10);
    selftest_bring_up();
    traffic(3);
    pause_run();
    tak_model_selftest_hold(1);
    for (int round = 0; round < 64; round++) begin
      int address = urange(2, built_patterns() - 3);
      int delay = round % 8;
      int lag = round / 8 % 4;
      longint write_cycle;
      longint read_cycle;
      longint response;
      longint accepted;
      bit [31:0] status;
      bit [31:0] outcome;
      bit [31:0] errors;
      bit [31:0] record;
      bit [143:0] pattern = tables.random_pattern(10);
      load_beat_t beats[$];
      tables.pattern[address] = pattern;
      tables.marked[address] = 1;
      tables.pack_patterns(beats, address, 1);
      load(beats);
      clocks(delay);
      write_and_read(SELFTEST_CTRL, selftest_word(address - 2, 5), `TAK_R_STATUS, lag, status, write_cycle, read_cycle,
                     response);
      do read_at(SELFTEST_STATUS, outcome, accepted); while (outcome[SELFTEST_BUSY] && cycle < response + 2000);
      reg_read(SELFTEST_ERRORS, errors);
      reg_read(SELFTEST_RECORD, record);
      if (read_cycle == response - 1) begin
        bit allowed = status[0] && !status[3] && !status[6];
        judged++;
        if (!allowed) busy_seen++;
        if (allowed == outcome[SELFTEST_REFUSED])
          sb.error($sformatf("round %0d: STATUS %08x in the cycle before the start took effect, SELFTEST_STATUS %08x",
                             round, status, outcome));
      end
      if (!outcome[SELFTEST_REFUSED]) begin
        taken++;
        cover_hit("start right after a load");
        if (outcome != (32'h0006_0000 | 32'(address + 3)) || errors != 0 || record != 0)
          sb.error($sformatf("round %0d: pattern %0d written %0d cycles before the start, SELFTEST_STATUS %08x, SELFTEST_ERRORS %0d, record %08x",
                             round, address, delay, outcome, errors, record));
      end else if (outcome[SELFTEST_DONE] || outcome[SELFTEST_PASS] || outcome[SELFTEST_BUSY])
        sb.error($sformatf("round %0d: SELFTEST_STATUS %08x after a refused start", round, outcome));
      $display("round %0d: start %0d cycles after the packet, STATUS %08x read %0d cycles after the start took effect, SELFTEST_STATUS %08x",
               round, delay, status, read_cycle - response, outcome);
      wait_status_idle();
    end
    tak_model_selftest_hold(0);
    $display("start after load: %0d of 64 starts judged by a STATUS read in the cycle before they took effect, %0d of them saw the datapath busy, %0d accepted",
             judged, busy_seen, taken);
    if (judged == 0 || busy_seen == 0 || busy_seen == judged)
      sb.error("the starts judged by a STATUS read did not meet both a busy and an idle datapath");
    if (taken == 0) sb.error("every start right after a packet was refused");
    selftest_run(0, built_patterns(), "after the loads");
    expect_pass("after the loads");
    resume_run();
    traffic(4);
  endtask

  // ------------------------------------------------------------------
  // Match flops held by force
  // ------------------------------------------------------------------
  function automatic bit equal_but(bit [143:0] x, bit [143:0] y, int skip);
    for (int l = 0; l < 8; l++)
      if (l != skip && x[18 * l +: 16] != y[18 * l +: 16]) return 0;
    return 1;
  endfunction

  function automatic bit model_has_record(bit [31:0] word);
    for (int i = 0; i < tak_model_selftest_total(); i++)
      if (tak_model_selftest_record_word(i) == word) return 1;
    return 0;
  endfunction

  // Checks of the range ahead of an address, which the contexts take in turn
  function automatic int checks_before(int first, int address);
    int count = 0;
    for (int c = first; c < address; c++) begin
      bit [143:0] word;
      if (tak_dpi_copy(c, word)) count++;
    end
    return count;
  endfunction

  // Pattern a (slot 0) with a match flop held at 0, and pattern b (slot 1), equal to a but on one
  // layer, with that layer's match flop held at 1. Held in both contexts, a fails its own check
  // as a disabled pattern would, and b fires in the check of a as if it held a's word. Held in one
  // context, a fails only the checks that this context takes: the first check of a run goes where
  // the next event would go, which after a flush is context 0, and the checks alternate.
  task automatic test_selftest_upset_match();
    int a = STUCK_BASE;
    int b = STUCK_BASE + 1;
    int layer_a = urange(0, 7);
    int layer_b = urange(0, 7);
    int rounds = 8;
    int events = 0;
    int found = 0;
    bit [143:0] word_a;
    bit [143:0] word_b;
    bit [143:0] modeled;
    bit enable;
    int first;
    int count;
    int other;
    int copy;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(5, 10);
    tables.pattern[a] = tables.random_pattern(30);
    tables.pattern[b] = tables.pattern[a];
    do tables.pattern[b][18 * layer_b +: 16] = tables.random_ss(layer_b);
    while (tables.pattern[b][18 * layer_b +: 16] == tables.pattern[a][18 * layer_b +: 16]);
    tables.pattern[b][18 * layer_b + 16 +: 2] = 2'(urange(0, 3));
    tables.marked[a] = 1;
    tables.marked[b] = 1;
    // Only a may meet b's held flop
    for (int c = 0; c < PATTERNS; c++)
      if (c != a && c != b && equal_but(tables.pattern[c], tables.pattern[a], layer_b)) tables.pattern[c] = 0;
    if (NUM_BANKS > 1) begin
      tables.mark_used(PATTERNS, 1);
      tables.marked[a] = 1;
      tables.marked[b] = 1;
    end
    selftest_bring_up();
    traffic(4);
    pause_run();
    read_pattern_flops(a, word_a, enable);
    read_pattern_flops(b, word_b, enable);

    // Held at 0 in both contexts, alone and beside a word and a copy upset
    hold_match(0, 0, layer_a, 0);
    hold_match(0, 1, layer_a, 0);
    tak_dpi_set_pattern(a, word_a, 0);
    selftest_run(0, built_patterns(), "a held at 0, whole range");
    if (!model_has_record(32'h8100_0000 | 32'(a))) sb.error("a held at 0: the model has no kind 1 record of a");
    do other = loaded_address(); while (other == a || other == b);
    do copy = loaded_address(); while (copy == a || copy == b || copy == other);
    upset_pattern_bit(other, 18 * urange(0, 7) + urange(0, 15));
    upset_copy_bit(copy, 18 * urange(0, 7) + urange(0, 15));
    selftest_run(0, built_patterns(), "a held at 0 with two more upsets", 1);
    reload_patterns('{other, copy});
    first = urange(a > 30 ? a - 30 : 0, a);
    selftest_run(first, urange(a - first + 1, built_patterns() - first), "a held at 0, partial range");
    hold_match(0, 0, layer_a, -1);
    hold_match(0, 1, layer_a, -1);
    tak_dpi_set_pattern(a, word_a, 1);
    selftest_run(first, b - first + 1, "a let go");
    expect_pass("a let go");

    // Held at 1 in both contexts on b's differing layer, over ranges that end at a
    modeled = word_b;
    modeled[18 * layer_b +: 16] = word_a[18 * layer_b +: 16];
    hold_match(1, 0, layer_b, 1);
    hold_match(1, 1, layer_b, 1);
    tak_dpi_set_pattern(b, modeled, 1);
    for (int i = 0; i < 3; i++) begin
      first = i == 0 ? a : urange(a > 40 ? a - 40 : 0, a);
      selftest_run(first, a - first + 1, $sformatf("b held at 1 on layer %0d, range %0d to %0d", layer_b, first, a));
      if (tak_model_selftest_total() != 1 || !model_has_record(32'h8200_0000 | (32'(b) << 12) | 32'(a)))
        sb.error($sformatf("b held at 1: the model gives %0d records, not the one of a and b", tak_model_selftest_total()));
    end
    hold_match(1, 0, layer_b, -1);
    hold_match(1, 1, layer_b, -1);
    tak_dpi_set_pattern(b, word_b, 1);
    selftest_run(first, b - first + 1, "b let go");
    expect_pass("b let go");

    // Held at 0 in one context, with 0 or 1 events between the runs
    reg_write(`TAK_R_CTRL, 32'h2);
    wait_flush_done();
    for (int round = 0; round < rounds; round++) begin
      int held_context = round / 4 % 2;
      int index;
      bit hit;
      string name;
      // Ranges whose check of a falls in the held context in every other round
      for (int tries = 0; tries < 40; tries++) begin
        first = urange(a > 12 ? a - 12 : 0, a);
        index = checks_before(first, a);
        hit = (events + index) % 2 == held_context;
        if (hit == (round % 2 == 0)) break;
      end
      count = urange(a - first + 1, a - first + 8);
      if (first + count > built_patterns()) count = built_patterns() - first;
      name = $sformatf("a held at 0 in context %0d, %0d events after the flush, check %0d of the range", held_context, events,
                       index);
      hold_match(0, held_context, layer_a, 0);
      tak_dpi_set_pattern(a, word_a, !hit);
      selftest_run(first, count, name);
      if (model_has_record(32'h8100_0000 | 32'(a)) != hit) sb.error($sformatf("%s: the model disagrees", name));
      if (hit) found++;
      tak_dpi_set_pattern(a, word_a, 1);
      hold_match(0, held_context, layer_a, -1);
      if (chance(50)) begin
        resume_run();
        traffic(1);
        pause_run();
        events++;
      end
    end
    $display("a held in one context: found in %0d of %0d runs", found, rounds);
    if (found == 0 || found == rounds) sb.error("the held flop was found in every run or in none");

    reload_patterns('{a, b});
    selftest_run(0, built_patterns(), "after the reload");
    expect_pass("after the reload");
    resume_run();
    traffic(6);
    report_selftest_cycles();
  endtask

  // The context of every event, seen through a match flop of pattern a held at 0 in context 0
  // while the event runs. The model is given a word of a that differs on that layer for the events
  // that should take context 0, so an event in the other context fails the comparison. Between
  // the events come self-tests that end, that run aborts and that a flush aborts, which restarts
  // the event count.
  task automatic test_selftest_contexts();
    int a = STUCK_BASE;
    int layer = urange(0, 7);
    int rounds = 12;
    int events = 0;
    int sent = 0;
    int probed = 0;
    bit [143:0] word;
    bit [143:0] probe;
    bit enable;
    max_cycles = 4000000;
    void'($value$plusargs("rounds=%d", rounds));
    selftest_tables(5, 10);
    tables.pattern[a] = tables.random_pattern(0);
    tables.marked[a] = 1;
    for (int c = 0; c < PATTERNS; c++)
      if (c != a && equal_but(tables.pattern[c], tables.pattern[a], -1)) tables.pattern[c] = 0;
    if (NUM_BANKS > 1) begin
      tables.mark_used(PATTERNS, 1);
      tables.marked[a] = 1;
    end
    selftest_bring_up();
    traffic(3);
    pause_run();
    read_pattern_flops(a, word, enable);
    probe = word;
    probe[18 * layer +: 16] = ~word[18 * layer +: 16];
    reg_write(`TAK_R_CTRL, 32'h2);
    wait_flush_done();
    for (int round = 0; round < rounds; round++) begin
      int first = urange(0, built_patterns() - 1);
      int count = urange(1, built_patterns() - first);
      bit accepted;
      longint effect;
      string name;
      for (int e = 0; e < 1 + round % 3; e++) begin
        hold_match(0, 0, layer, 0);
        tak_dpi_set_pattern(a, events % 2 == 0 ? probe : word, 1);
        if (events % 2 == 0) probed++;
        resume_run();
        send_planted('{a});
        pause_run();
        events++;
        sent++;
        tak_dpi_set_pattern(a, word, 1);
        hold_match(0, 0, layer, -1);
      end
      name = $sformatf("round %0d, %0d events after the flush", round, events);
      case (round % 4)
        2: begin
          selftest_start(0, built_patterns(), accepted, name, 0);
          abort_at(urange(20, 400), 32'h2, effect);
          abort_conclude(effect, 1, {name, ", flush"});
          events = 0;
        end
        3: begin
          selftest_start(0, built_patterns(), accepted, name, 0);
          abort_at(urange(20, 400), 32'h1, effect);
          abort_conclude(effect, 0, {name, ", run set"});
          pause_run();
        end
        default: selftest_run(first, count, name);
      endcase
    end
    $display("contexts: %0d events, %0d of them probed in context 0", sent, probed);
    resume_run();
    traffic(6);
  endtask

  // ------------------------------------------------------------------
  // Cycles per checked address
  // ------------------------------------------------------------------
  // A clean whole range against the 16 cycles per checked address of the design budget, then a
  // bank with zero words and duplicates against the budget with its extra copy reads. The end is
  // the first SELFTEST_STATUS read that shows busy clear, a few cycles late at most.
  task automatic test_selftest_cycles();
    longint cycles;
    int checks;
    int address;
    max_cycles = 6000000;
    random_tables();
    for (int a = 0; a < PATTERNS; a++) begin
      tables.pattern[a] = tables.random_pattern(20);
      tables.marked[a] = 1;
    end
    if (NUM_BANKS > 1) tables.mark_used(PATTERNS, 0);
    selftest_bring_up();
    traffic(2);
    pause_run();
    selftest_run(0, built_patterns(), "clean whole range");
    expect_pass("clean whole range");
    cycles = selftest_end_cycle - selftest_effect;
    checks = tak_model_selftest_checks();
    $display("selftest cycles per checked address: %0.2f over %0d addresses", real'(cycles) / real'(checks), checks);
    if (checks != built_patterns())
      sb.error($sformatf("clean whole range: %0d checked addresses, not %0d", checks, built_patterns()));
    if (cycles > longint'(CHECK_BUDGET) * checks)
      sb.error($sformatf("clean whole range: %0d cycles for %0d checked addresses, over %0d per address", cycles,
                         checks, CHECK_BUDGET));
    if (cycles > selftest_budget())
      sb.error($sformatf("clean whole range: %0d cycles, over the budget of %0d", cycles, selftest_budget()));

    // Zero words and duplicates
    for (int a = 0; a < PATTERNS; a++)
      if (chance(30)) tables.pattern[a] = 0;
      else if (a > 0 && chance(20)) begin
        tables.pattern[a] = tables.pattern[urange(0, a - 1)];
        tables.pattern[a][16] = 1'b1;
      end
    load_tables(PATTERNS);
    selftest_run(0, built_patterns(), "zero words and duplicates");
    expect_pass("zero words and duplicates");
    cycles = selftest_end_cycle - selftest_effect;
    $display("zero words and duplicates: %0d cycles for %0d checked, %0d skipped and %0d other fired addresses, budget %0d",
             cycles, tak_model_selftest_checks(), tak_model_selftest_skips(), tak_model_selftest_fired_others(),
             selftest_budget());
    if (cycles > selftest_budget())
      sb.error($sformatf("zero words and duplicates: %0d cycles, over the budget of %0d", cycles, selftest_budget()));

    address = loaded_address();
    selftest_run(address, 1, "one address");
    $display("one address: %0d cycles from the start to the first read of busy clear",
             selftest_end_cycle - selftest_effect);
    resume_run();
    traffic(2);
  endtask

  // ------------------------------------------------------------------
  // Dispatch
  // ------------------------------------------------------------------
  function automatic bit selftest_test(string name);
    return name == "fault_paths" || (name.len() > 9 && name.substr(0, 8) == "selftest_");
  endfunction

  // The runs go in a process of their own, so that their code is compiled apart from the initial
  // block of the testbench, whose single function already takes most of the compile memory
  bit    selftest_go = 0;
  bit    selftest_finished = 0;
  string selftest_name;

  initial begin
    wait (selftest_go);
    case (selftest_name)
      "fault_paths": test_fault_paths();
      "selftest_clean": test_selftest_clean();
      "selftest_duplicates": test_selftest_duplicates();
      "selftest_disabled": test_selftest_disabled();
      "selftest_partial": test_selftest_partial();
      "selftest_upset_single": test_selftest_upset_single();
      "selftest_upset_multiple": test_selftest_upset_multiple();
      "selftest_lost": test_selftest_lost();
      "selftest_saturate": test_selftest_saturate();
      "selftest_events": test_selftest_events();
      "selftest_port_reset_partial": test_selftest_port_reset_partial();
      "selftest_copy_walk": test_selftest_copy_walk();
      "selftest_reset_mid": test_selftest_reset_mid();
      "selftest_range_edges": test_selftest_range_edges();
      "selftest_refused_after_pass": test_selftest_refused_after_pass();
      "selftest_flush_sweep": test_selftest_flush_sweep();
      "selftest_run_sweep": test_selftest_run_sweep();
      "selftest_meets": test_selftest_meets();
      "selftest_upset_match": test_selftest_upset_match();
      "selftest_cycles": test_selftest_cycles();
      "selftest_contexts": test_selftest_contexts();
      "selftest_after_load": test_selftest_after_load();
      default: $fatal(1, "TEST FAILED: unknown test %s", selftest_name);
    endcase
    report_selftest_cover();
    selftest_finished = 1;
  end

  task automatic run_selftest_test(string name);
    selftest_name = name;
    selftest_go = 1;
    wait (selftest_finished);
  endtask
