// Bank self-test engine unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_csr_selftest;

  localparam int NPAT = 4096;
  localparam int SMALL_PATTERNS = 16;
  localparam int CHECK_W = `TAK_LAYERS * `TAK_SS_W;
  localparam int DATA_W = `TAK_LAYERS * `TAK_SL_W;
  localparam int RECORDS = 16;
  localparam int ERRORS_MAX = 16'hFFFF;
  localparam int SATURATE_FIRST = 100;
  localparam int SATURATE_COUNT = 20;

  typedef logic [CHECK_W-1:0] ss_t;
  typedef logic [`TAK_PATTERN_W-1:0] word_t;
  typedef int addr_q_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush = 1'b0;
  logic run_set = 1'b0;
  logic allow = 1'b1;
  logic next_ctx = 1'b0;
  logic ctrl_write = 1'b0;
  logic [31:0] write_data = '0;
  logic [3:0] write_strobe = '0;
  logic record_pop = 1'b0;
  word_t copy_rd_data = '0;
  logic road_valid = 1'b0;
  logic [`TAK_ROAD_W-1:0] road = '0;
  logic road_done = 1'b0;

  // The full build (4,096 patterns) and the formal build (16). A run drives one of them
  // (+formal_build=1 picks the formal one) and holds the other idle.
  bit formal_build = 1'b0;
  logic [31:0] dut_ctrl_value[2];
  logic [31:0] dut_status_value[2];
  logic [31:0] dut_errors_value[2];
  logic [31:0] dut_record_value[2];
  logic [1:0] dut_busy;
  logic [1:0] dut_error_flag;
  logic [1:0] dut_clear;
  logic [1:0] dut_copy_rd_en;
  logic [`TAK_ROAD_W-1:0] dut_copy_rd_addr[2];
  logic [1:0] dut_tree_valid;
  logic [`TAK_KIND_W-1:0] dut_tree_kind[2];
  logic [`TAK_LAYERS-1:0] dut_tree_lane_valid[2];
  logic [DATA_W-1:0] dut_tree_data[2];

  logic busy;
  wire start_allow = allow && !busy;

  tak_csr_selftest #(
      .NUM_BANKS    (8),
      .BANK_PATTERNS(512)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush && !formal_build),
      .run_set        (run_set && !formal_build),
      .start_allow    (start_allow),
      .next_ctx       (next_ctx),
      .ctrl_write     (ctrl_write && !formal_build),
      .write_data     (write_data),
      .write_strobe   (write_strobe),
      .record_pop     (record_pop && !formal_build),
      .ctrl_value     (dut_ctrl_value[0]),
      .status_value   (dut_status_value[0]),
      .errors_value   (dut_errors_value[0]),
      .record_value   (dut_record_value[0]),
      .busy           (dut_busy[0]),
      .error_flag     (dut_error_flag[0]),
      .clear          (dut_clear[0]),
      .copy_rd_en     (dut_copy_rd_en[0]),
      .copy_rd_addr   (dut_copy_rd_addr[0]),
      .copy_rd_data   (copy_rd_data),
      .tree_valid     (dut_tree_valid[0]),
      .tree_kind      (dut_tree_kind[0]),
      .tree_lane_valid(dut_tree_lane_valid[0]),
      .tree_data      (dut_tree_data[0]),
      .road_valid     (road_valid && !formal_build),
      .road           (road),
      .road_done      (road_done && !formal_build)
  );

  tak_csr_selftest #(
      .NUM_BANKS    (1),
      .BANK_PATTERNS(SMALL_PATTERNS)
  ) dut_small (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush && formal_build),
      .run_set        (run_set && formal_build),
      .start_allow    (start_allow),
      .next_ctx       (next_ctx),
      .ctrl_write     (ctrl_write && formal_build),
      .write_data     (write_data),
      .write_strobe   (write_strobe),
      .record_pop     (record_pop && formal_build),
      .ctrl_value     (dut_ctrl_value[1]),
      .status_value   (dut_status_value[1]),
      .errors_value   (dut_errors_value[1]),
      .record_value   (dut_record_value[1]),
      .busy           (dut_busy[1]),
      .error_flag     (dut_error_flag[1]),
      .clear          (dut_clear[1]),
      .copy_rd_en     (dut_copy_rd_en[1]),
      .copy_rd_addr   (dut_copy_rd_addr[1]),
      .copy_rd_data   (copy_rd_data),
      .tree_valid     (dut_tree_valid[1]),
      .tree_kind      (dut_tree_kind[1]),
      .tree_lane_valid(dut_tree_lane_valid[1]),
      .tree_data      (dut_tree_data[1]),
      .road_valid     (road_valid && formal_build),
      .road           (road),
      .road_done      (road_done && formal_build)
  );

  wire [31:0] ctrl_value = dut_ctrl_value[formal_build];
  wire [31:0] status_value = dut_status_value[formal_build];
  wire [31:0] errors_value = dut_errors_value[formal_build];
  wire [31:0] record_value = dut_record_value[formal_build];
  assign busy = dut_busy[formal_build];
  wire error_flag = dut_error_flag[formal_build];
  wire clear = dut_clear[formal_build];
  wire copy_rd_en = dut_copy_rd_en[formal_build];
  wire [`TAK_ROAD_W-1:0] copy_rd_addr = dut_copy_rd_addr[formal_build];
  wire tree_valid = dut_tree_valid[formal_build];
  wire [`TAK_KIND_W-1:0] tree_kind = dut_tree_kind[formal_build];
  wire [`TAK_LAYERS-1:0] tree_lane_valid = dut_tree_lane_valid[formal_build];
  wire [DATA_W-1:0] tree_data = dut_tree_data[formal_build];

  wire [12:0] st_current = status_value[`TAK_STS_CURRENT];
  wire st_busy = status_value[`TAK_STS_BUSY];
  wire st_done = status_value[`TAK_STS_DONE];
  wire st_pass = status_value[`TAK_STS_PASS];
  wire st_refused = status_value[`TAK_STS_REFUSED];
  wire st_aborted = status_value[`TAK_STS_ABORTED];
  wire st_lost = status_value[`TAK_STS_LOST];

  always #1 clk = ~clk;

  // Settings
  int seed;
  int sessions;
  int zero_pct;
  int dup_pct;
  int upsets;
  int clones;
  int read_pct;
  int abort_pct;
  int abort_kind;
  int busy_write_pct;
  int refuse;
  int gap_pct;
  bit full_first;
  bit penc_timing;
  bit regen;
  bit saturate;
  int npat;

  int errors = 0;
  longint cyc = 0;

  task automatic fail(string text);
    $error("cycle %0d: %s", cyc, text);
    errors++;
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // Copy and bank. The bank is a separate array, so an upset makes it differ from its copy.
  word_t copy_mem[NPAT];
  bit bank_en[NPAT];
  ss_t bank_ss[NPAT];
  addr_q_t bank_index[ss_t];

  function automatic ss_t ss_of(word_t w);
    ss_t s;
    for (int l = 0; l < `TAK_LAYERS; l++) s[16*l+:16] = w[`TAK_LWORD_W*l+:16];
    return s;
  endfunction

  function automatic word_t random_word(ss_t s);
    word_t w = '0;
    for (int l = 0; l < `TAK_LAYERS; l++) begin
      w[`TAK_LWORD_W*l+:16] = s[16*l+:16];
      w[`TAK_LWORD_W*l+16+:2] = 2'($urandom);
    end
    return w;
  endfunction

  function automatic ss_t random_ss();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic void index_bank();
    bank_index.delete();
    for (int a = 0; a < npat; a++) begin
      if (bank_en[a]) bank_index[bank_ss[a]].push_back(a);
    end
  endfunction

  function automatic int random_nonzero();
    int a;
    for (int tries = 0; tries < 1000; tries++) begin
      a = $urandom_range(0, npat - 1);
      if (copy_mem[a] != '0) return a;
    end
    return -1;
  endfunction

  function automatic int random_zero();
    int a;
    for (int tries = 0; tries < 1000; tries++) begin
      a = $urandom_range(0, npat - 1);
      if (copy_mem[a] == '0) return a;
    end
    return -1;
  endfunction

  // Zero words are disabled patterns, and a duplicate takes the superstrips of an earlier
  // address with other don't-care bits
  int upsets_done = 0;
  int clone_sources[$];
  task automatic make_patterns();
    int last_nonzero[$];
    for (int a = 0; a < NPAT; a++) begin
      copy_mem[a] = '0;
      bank_en[a]  = 1'b0;
      bank_ss[a]  = '0;
    end
    for (int a = 0; a < npat; a++) begin
      ss_t s;
      if ($urandom_range(0, 99) < zero_pct) continue;
      if (last_nonzero.size() > 0 && $urandom_range(0, 99) < dup_pct) begin
        s = ss_of(copy_mem[last_nonzero[$urandom_range(0, last_nonzero.size() - 1)]]);
      end else if ($urandom_range(0, 199) == 0) begin
        s = '0;
      end else begin
        s = random_ss();
      end
      copy_mem[a] = random_word(s);
      if (copy_mem[a] == '0) copy_mem[a][`TAK_PW_DC_LSB] = 1'b1;
      bank_en[a] = 1'b1;
      bank_ss[a] = s;
      last_nonzero.push_back(a);
      if (last_nonzero.size() > 6) void'(last_nonzero.pop_front());
    end

    for (int u = 0; u < upsets; u++) begin
      int p = random_nonzero();
      int q = random_nonzero();
      int z = random_zero();
      int bit_index = $urandom_range(0, CHECK_W - 1);
      if (p < 0) break;
      case ($urandom_range(0, 4))
        0: bank_ss[p][bit_index] = !bank_ss[p][bit_index];
        1: bank_en[p] = 1'b0;
        2: begin
          if (z >= 0) begin
            bank_en[z] = 1'b1;
            bank_ss[z] = ss_of(copy_mem[q]);
          end
        end
        3: copy_mem[p][`TAK_LWORD_W*(bit_index/16)+bit_index%16] =
            !copy_mem[p][`TAK_LWORD_W*(bit_index/16)+bit_index%16];
        default: bank_ss[p] = ss_of(copy_mem[q]);
      endcase
      upsets_done++;
    end

    // A clone gives the superstrips of one address to blocks of its neighbours in the bank. When
    // the address itself is upset too, its check gives a kind 1 and a kind 2 record in the cycle
    // of the first address above it, which a lower block of 14 or 15 places at the FIFO's end.
    clone_sources.delete();
    for (int c = 0; c < clones; c++) begin
      int r = random_nonzero();
      int lower = $urandom_range(0, 2) == 0 ? $urandom_range(0, 30) : $urandom_range(14, 15);
      int upper = $urandom_range(1, 30);
      if (r < 0) break;
      for (int p = r - lower; p < r + 1 + upper && p < npat; p++) begin
        if (p >= 0 && p != r) begin
          copy_mem[p] = random_word(random_ss());
          bank_en[p]  = 1'b1;
          bank_ss[p]  = ss_of(copy_mem[r]);
        end
      end
      if ($urandom_range(0, 2) != 0) bank_ss[r][$urandom_range(0, CHECK_W - 1)] ^= 1'b1;
      clone_sources.push_back(r);
    end
    // Saturation: the bank holds one set of superstrips everywhere, and only the copy words of
    // SATURATE_FIRST to SATURATE_FIRST + 19 have it, so each of their checks gives a kind 2
    // record for every other address
    if (saturate) begin
      ss_t common = random_ss();
      for (int a = 0; a < npat; a++) begin
        bit in_range = a >= SATURATE_FIRST && a < SATURATE_FIRST + SATURATE_COUNT;
        copy_mem[a] = random_word(in_range ? common : random_ss());
        bank_en[a] = 1'b1;
        bank_ss[a] = common;
      end
    end
    index_bank();
  endtask

  // Reference records of the check of a
  function automatic void reference_records(int a, ref logic [25:0] list[$]);
    ss_t s = ss_of(copy_mem[a]);
    addr_q_t fired;
    bit own = 1'b0;
    bit placed = 1'b0;
    if (bank_index.exists(s)) fired = bank_index[s];
    foreach (fired[i]) if (fired[i] == a) own = 1'b1;
    foreach (fired[i]) begin
      int b = fired[i];
      if (!own && !placed && b > a) begin
        list.push_back({`TAK_STK_MISSING, 12'd0, 12'(a)});
        placed = 1'b1;
      end
      if (b != a && !(copy_mem[b] != '0 && ss_of(copy_mem[b]) == s)) begin
        list.push_back({`TAK_STK_EXTRA, 12'(b), 12'(a)});
      end
    end
    if (!own && !placed) list.push_back({`TAK_STK_MISSING, 12'd0, 12'(a)});
  endfunction

  // Reference of the run being started
  int run_first;
  int run_end;
  int nonzero[$];
  int nonzero_index[NPAT];
  logic [25:0] expected[$];
  int records_below[NPAT + 1];
  int flagged_below[NPAT + 1];
  int fired_others;

  task automatic plan_run(int first, int count);
    run_first = first;
    run_end = first + count;
    nonzero.delete();
    expected.delete();
    fired_others = 0;
    flagged_below[first] = 0;
    for (int a = first; a < first + count; a++) begin
      int records_before = expected.size();
      records_below[a] = expected.size();
      flagged_below[a+1] = flagged_below[a];
      nonzero_index[a] = -1;
      if (copy_mem[a] == '0) continue;
      nonzero_index[a] = nonzero.size();
      nonzero.push_back(a);
      reference_records(a, expected);
      if (expected.size() != records_before) flagged_below[a+1]++;
      if (bank_index.exists(ss_of(copy_mem[a]))) begin
        fired_others += bank_index[ss_of(copy_mem[a])].size();
        if (bank_en[a] && bank_ss[a] == ss_of(copy_mem[a])) fired_others--;
      end
    end
    records_below[first+count] = expected.size();
  endtask

  // Fields of SELFTEST_CTRL as the testbench expects them
  logic [11:0] field_first = '0;
  logic [12:0] field_count = '0;

  // Run state seen by the monitor
  bit run_open = 1'b0;
  longint run_start_cycle;
  longint run_end_cycle;
  bit run_aborted;
  bit run_refused;
  int run_outcome_current;
  longint done_cycle[$];
  longint ahead_cycle[NPAT];
  int ahead_next;
  int records_read;
  int records_read_busy;
  int flags_seen;
  bit lookup_due = 1'b0;
  int lookup_addr;
  bit busy_prev = 1'b0;
  bit abort_prev = 1'b0;
  bit refused_expected = 1'b0;
  int run_checks_done;
  int outcome_count;
  int aborted_count;
  int done_at_abort_count;

  // Bank readout: at most two checks, read out oldest first
  typedef struct {
    bit ctx;
    ss_t ss;
    int index;
    longint trailer_cycle;
  } check_t;
  check_t bank_q[$];
  int beat_state = 0;
  longint beat_cycle;
  check_t building;
  bit expected_ctx;
  int checks_issued;
  int ro_state = 0;
  addr_q_t ro_fired;
  int ro_pos;
  longint ro_next;
  longint last_done = -10;
  longint last_road = -10;
  int ro_index;
  int ro_checked;

  // Pending check of a SELFTEST_CTRL write, judged in the cycle after it
  bit write_due = 1'b0;
  bit write_accepted;
  bit write_was_busy;
  logic [31:0] write_status_before;
  logic [31:0] write_errors_before;
  logic [31:0] write_record_before;

  function automatic logic [`TAK_DESC_W-1:0] check_descriptor(bit ctx);
    logic [`TAK_DESC_W-1:0] d = '0;
    d[`TAK_D_CTX] = ctx;
    d[`TAK_D_EIGHT] = 1'b1;
    d[`TAK_D_THRESHOLD] = 4'd8;
    d[`TAK_D_REQUIRED] = 8'hFF;
    d[`TAK_D_CHECK] = 1'b1;
    d[`TAK_D_SELFTEST] = 1'b1;
    return d;
  endfunction

  // Outcome of a run whose last busy cycle was last: a check is finished when its end came two
  // cycles before, and a zero word is skipped when it was read by the cycle before
  function automatic int lowest_unresolved(longint last);
    for (int a = run_first; a < run_end; a++) begin
      if (copy_mem[a] == '0) begin
        if (ahead_cycle[a] < 0 || ahead_cycle[a] > last - 1) return a;
      end else begin
        int n = nonzero_index[a];
        if (n >= done_cycle.size() || done_cycle[n] > last - 2) return a;
      end
    end
    return run_end;
  endfunction

  always @(posedge clk) begin
    bit abort_now;
    bit drive_road;
    if (!rst_n) begin
      bank_q.delete();
      beat_state = 0;
      ro_state = 0;
      road_valid <= 1'b0;
      road_done <= 1'b0;
      write_due = 1'b0;
      busy_prev = 1'b0;
      lookup_due = 1'b0;
    end else begin
      abort_now = busy && (dp_flush || run_set);
      if (clear !== (busy && run_set)) fail("clear is not busy and run set");
      if (tree_valid && !busy) fail("tree beat while not busy");
      if (!tree_valid && (tree_kind != 0 || tree_lane_valid != 0 || tree_data != 0))
        fail("beat fields not 0 between beats");
      if (copy_rd_en && !busy) fail("copy read while not busy");
      if (error_flag && !busy) fail("error flag while not busy");
      if (st_busy !== busy) fail("status busy differs from busy");
      if (^status_value === 1'bx || ^record_value === 1'bx || ^errors_value === 1'bx)
        fail("unknown bit in a read value");

      // SELFTEST_CTRL write of the cycle before
      if (write_due) begin
        write_due = 1'b0;
        if (ctrl_value !== {3'd0, field_count, 4'd0, field_first})
          fail($sformatf("CTRL reads %h, expected F %0d K %0d", ctrl_value, field_first,
                         field_count));
        if (write_accepted) begin
          if (!busy || st_done || st_aborted || st_refused || st_lost || errors_value != 0 ||
              record_value != 0 || st_current != 13'(run_first))
            fail($sformatf("status %h errors %0d record %h after an accepted start",
                           status_value, errors_value, record_value));
        end else if (write_was_busy) begin
          if (refused_expected && !st_refused) fail("refused clear after a start while busy");
        end else begin
          logic [31:0] status_expected;
          status_expected = write_status_before;
          if (refused_expected) begin
            status_expected[`TAK_STS_REFUSED] = 1'b1;
            status_expected[`TAK_STS_DONE] = 1'b0;
            status_expected[`TAK_STS_PASS] = 1'b0;
            status_expected[`TAK_STS_ABORTED] = 1'b0;
          end
          if (status_value !== status_expected || errors_value !== write_errors_before ||
              record_value !== write_record_before)
            fail($sformatf("status %h errors %0d record %h after a write, expected %h %0d %h",
                           status_value, errors_value, record_value, status_expected,
                           write_errors_before, write_record_before));
        end
      end

      // Records read, in the order of the reference, and only of finished checks
      if (record_pop) begin
        if (record_value[31]) begin
          if (records_read >= expected.size()) begin
            fail($sformatf("record %h beyond the %0d of the range", record_value,
                           expected.size()));
          end else if (record_value !== {1'b1, 5'd0, expected[records_read]}) begin
            fail($sformatf("record %0d reads %h, expected %h", records_read, record_value,
                           {1'b1, 5'd0, expected[records_read]}));
          end
          if (busy && record_value[11:0] >= st_current)
            fail($sformatf("record %h read while busy at current address %0d", record_value,
                           st_current));
          records_read++;
          if (busy) records_read_busy++;
        end else if (record_value !== 32'd0) begin
          fail($sformatf("record %h without its valid bit", record_value));
        end
      end

      // Copy reads: a lookup in the cycle after its road, otherwise the next read-ahead address
      if (copy_rd_en) begin
        if (lookup_due && copy_rd_addr == lookup_addr[11:0]) begin
          lookup_due = 1'b0;
        end else begin
          if (int'(copy_rd_addr) != ahead_next || ahead_next >= run_end)
            fail($sformatf("copy read of %0d, expected the read-ahead of %0d below %0d",
                           copy_rd_addr, ahead_next, run_end));
          ahead_cycle[copy_rd_addr] = cyc;
          ahead_next++;
        end
      end
      if (lookup_due) fail($sformatf("no lookup of fired address %0d", lookup_addr));
      lookup_due = 1'b0;
      if (busy && !abort_now && road_valid && int'(road) != ro_checked) begin
        lookup_due  = 1'b1;
        lookup_addr = road;
      end
      if (busy && !abort_now && road_done) done_cycle.push_back(cyc);
      if (error_flag) flags_seen++;

      // Check beats
      if (dp_flush || clear) begin
        bank_q.delete();
        beat_state = 0;
        ro_state   = 0;
      end else if (tree_valid) begin
        case (beat_state)
          0: begin
            if (tree_kind != `TAK_K_HDR) fail("check does not begin with a header");
            if (tree_data !== {{(`TAK_LAYERS * `TAK_SL_W - `TAK_DESC_W) {1'b0}},
                               check_descriptor(expected_ctx)} || tree_lane_valid != 0)
              fail($sformatf("header %h, expected context %0d", tree_data[`TAK_DESC_W-1:0],
                             expected_ctx));
            if (bank_q.size() >= 2) fail("third check while the bank holds two");
            if (checks_issued >= nonzero.size()) fail("more checks than non-zero words");
            expected_ctx = !expected_ctx;
            building.ctx = tree_data[`TAK_D_CTX];
            building.index = checks_issued++;
            beat_state = 1;
          end
          1: begin
            if (tree_kind != `TAK_K_DATA || tree_lane_valid != 8'hFF || cyc != beat_cycle + 1)
              fail("hit beat not right after its header");
            for (int l = 0; l < `TAK_LAYERS; l++) begin
              building.ss[16*l+:16] = tree_data[32*l+16+:16];
              if (tree_data[32*l+:16] != 0) fail("coordinate bits set in the hit beat");
            end
            if (building.index < nonzero.size() &&
                building.ss != ss_of(copy_mem[nonzero[building.index]]))
              fail($sformatf("check %0d has superstrips %h, expected those of %0d",
                             building.index, building.ss, nonzero[building.index]));
            beat_state = 2;
          end
          default: begin
            if (tree_kind != `TAK_K_TRL || tree_lane_valid != 0 || tree_data != 0 ||
                cyc != beat_cycle + 1)
              fail("trailer not right after its hit beat");
            building.trailer_cycle = cyc;
            bank_q.push_back(building);
            beat_state = 0;
          end
        endcase
        beat_cycle = cyc;
      end else if (beat_state != 0) begin
        fail("check beats not on consecutive cycles");
        beat_state = 0;
      end

      // End of a run
      if (busy_prev && !busy) begin
        int lowest;
        int errors_expected;
        bit finished;
        lowest = lowest_unresolved(cyc - 1);
        finished = (lowest == run_end);
        if (!abort_prev && !finished)
          fail($sformatf("run ended with %0d unresolved", lowest));
        errors_expected = records_below[lowest] > ERRORS_MAX ? ERRORS_MAX : records_below[lowest];
        if (st_done !== finished || st_aborted !== !finished || st_current != 13'(lowest) ||
            errors_value != errors_expected || st_pass !== (finished && records_below[lowest] == 0))
          fail($sformatf(
              "end of run: status %h errors %0d, expected current %0d errors %0d done %0d",
              status_value, errors_value, lowest, errors_expected, finished));
        if (records_below[lowest] > ERRORS_MAX) saturated_runs++;
        if (st_refused !== run_refused) fail("refused bit at the end of the run");
        if (flags_seen != flagged_below[lowest])
          fail($sformatf("%0d error flags, expected %0d", flags_seen, flagged_below[lowest]));
        run_outcome_current = lowest;
        run_end_cycle = cyc;
        run_open = 1'b0;
        outcome_count++;
        if (!finished) aborted_count++;
        if (finished && abort_prev) done_at_abort_count++;
      end

      // SELFTEST_CTRL write of this cycle
      if (ctrl_write) begin
        logic [11:0] first;
        logic [12:0] count;
        bit start;
        first = field_first;
        count = field_count;
        start = write_strobe[3] && write_data[31];
        if (write_strobe[0]) first[7:0] = write_data[7:0];
        if (write_strobe[1]) first[11:8] = write_data[11:8];
        if (write_strobe[2]) count[7:0] = write_data[23:16];
        if (write_strobe[3]) count[12:8] = write_data[28:24];
        write_accepted = start && allow && !busy && count != 0 && int'(first) + int'(count) <= npat;
        write_was_busy = busy;
        refused_expected = start && !write_accepted;
        write_status_before = status_value;
        write_errors_before = errors_value;
        write_record_before = record_value;
        if (!refused_expected) begin
          field_first = first;
          field_count = count;
        end
        if (write_accepted) begin
          if (int'(first) != run_first || int'(first) + int'(count) != run_end)
            fail($sformatf("start of F %0d K %0d accepted, planned F %0d end %0d", first, count,
                           run_first, run_end));
          run_open = 1'b1;
          run_start_cycle = cyc;
          run_aborted = 1'b0;
          run_refused = 1'b0;
          done_cycle.delete();
          for (int a = 0; a < NPAT; a++) ahead_cycle[a] = -1;
          ahead_next = run_first;
          records_read = 0;
          records_read_busy = 0;
          flags_seen = 0;
          expected_ctx = next_ctx;
          checks_issued = 0;
        end
        if (refused_expected && busy) run_refused = 1'b1;
        write_due = 1'b1;
      end

      // Roads for the next cycle
      drive_road = 1'b0;
      road_valid <= 1'b0;
      road_done  <= 1'b0;
      if (ro_state == 0 && bank_q.size() > 0 && !(dp_flush || clear)) begin
        longint begin_cycle;
        if (penc_timing) begin
          begin_cycle = bank_q[0].trailer_cycle + 5;
          if (last_done > begin_cycle) begin_cycle = last_done;
          ro_next = begin_cycle + 7;
        end else begin
          longint earliest;
          earliest = last_done + $urandom_range(0, 2);
          begin_cycle = bank_q[0].trailer_cycle + $urandom_range(1, 6);
          if (earliest > begin_cycle) begin_cycle = earliest;
          ro_next = begin_cycle + $urandom_range(1, 6);
        end
        ro_fired.delete();
        if (bank_index.exists(bank_q[0].ss)) ro_fired = bank_index[bank_q[0].ss];
        ro_pos = 0;
        ro_index = bank_q[0].index;
        ro_checked = ro_index < nonzero.size() ? nonzero[ro_index] : -1;
        ro_state = 1;
      end
      if (ro_state == 1 && !(dp_flush || clear) && cyc + 1 >= ro_next) begin
        if (ro_pos < ro_fired.size()) begin
          if (cyc + 1 >= last_done + 3 && (penc_timing || $urandom_range(0, 99) >= gap_pct)) begin
            drive_road = 1'b1;
            road_valid <= 1'b1;
            road <= 12'(ro_fired[ro_pos++]);
            last_road = cyc + 1;
            ro_next = penc_timing ? cyc + 2 : cyc + 1 + (($urandom_range(0, 99) < gap_pct) ?
                $urandom_range(1, 3) : 0);
            if (ro_pos == ro_fired.size())
              ro_next = cyc + 1 + (penc_timing ? 2 : $urandom_range(1, 3));
          end
        end else if (cyc + 1 > last_road) begin
          road_done <= 1'b1;
          last_done = cyc + 1;
          void'(bank_q.pop_front());
          ro_state = 0;
        end
      end
      if (!drive_road) road <= 12'($urandom);

      busy_prev  = busy;
      abort_prev = abort_now;
      cyc++;
    end
  end

  // Copy RAM with its registered read, and junk on the output in the other cycles
  always @(posedge clk) begin
    if (copy_rd_en) copy_rd_data <= copy_mem[copy_rd_addr];
    else copy_rd_data <= 144'({$urandom, $urandom, $urandom, $urandom, $urandom});
  end

  // Register access from the testbench, driven at the falling edge
  task automatic write_ctrl(logic [31:0] data, logic [3:0] strobe);
    @(negedge clk);
    ctrl_write   = 1'b1;
    write_data   = data;
    write_strobe = strobe;
    @(negedge clk);
    ctrl_write   = 1'b0;
    write_strobe = '0;
  endtask

  task automatic pop_record();
    @(negedge clk);
    record_pop = 1'b1;
    @(negedge clk);
    record_pop = 1'b0;
  endtask

  task automatic pulse(bit by_run);
    @(negedge clk);
    if (by_run) run_set = 1'b1;
    else dp_flush = 1'b1;
    @(negedge clk);
    run_set  = 1'b0;
    dp_flush = 1'b0;
  endtask

  // A start write strobes the bytes that change and, at random, some of those that do not
  function automatic logic [3:0] start_strobes(int first, int count);
    logic [3:0] strobe = 4'b1000;
    if (first[7:0] != field_first[7:0] || $urandom_range(0, 1)) strobe[0] = 1'b1;
    if (first[11:8] != field_first[11:8] || $urandom_range(0, 1)) strobe[1] = 1'b1;
    if (count[7:0] != field_count[7:0] || $urandom_range(0, 1)) strobe[2] = 1'b1;
    return strobe;
  endfunction

  function automatic logic [31:0] ctrl_word(int first, int count, bit start);
    return {start, 2'($urandom), 13'(count), 4'($urandom), 12'(first)};
  endfunction

  // Read every record left, up to the first empty read
  task automatic drain();
    int reads = 0;
    forever begin
      bit empty;
      @(negedge clk);
      empty = !record_value[31];
      record_pop = 1'b1;
      @(negedge clk);
      record_pop = 1'b0;
      if (empty) break;
      if (++reads > 40) begin
        fail("more than 16 records in the FIFO");
        break;
      end
    end
  endtask

  function automatic void pick_range(output int first, output int count);
    int r = $urandom_range(0, 99);
    if (r < 15) count = 1;
    else if (r < 25) count = 2;
    else if (r < 60) count = $urandom_range(3, 24);
    else if (r < 90) count = $urandom_range(25, 200);
    else count = $urandom_range(1, npat);
    if (count > npat) count = npat;
    first = $urandom_range(0, npat - count);
  endfunction

  int total_checks = 0;
  int total_skipped = 0;
  longint total_cycles = 0;
  int total_fired_others = 0;
  int lost_runs = 0;
  int saturated_runs = 0;

  // One self-test run with its checks
  task automatic session(int s);
    int first;
    int count;
    bit aborting;
    longint abort_at;
    longint estimate;
    longint started;
    int budget;
    bit by_run;

    if (s == 0 && full_first) begin
      first = 0;
      count = npat;
    end else if (saturate) begin
      first = SATURATE_FIRST;
      count = SATURATE_COUNT;
    end else if (clone_sources.size() > 0 && $urandom_range(0, 1)) begin
      first = clone_sources[$urandom_range(0, clone_sources.size() - 1)];
      count = $urandom_range(0, 2) == 0 ? 1 : $urandom_range(1, 120);
      if (first + count > npat) count = npat - first;
    end else begin
      pick_range(first, count);
    end
    plan_run(first, count);
    estimate = 9 * nonzero.size() + count + fired_others + 25;
    aborting = $urandom_range(0, 99) < abort_pct;
    by_run = (abort_kind == 2) ? 1'b1 : (abort_kind == 1) ? 1'b0 : 1'($urandom_range(0, 1));
    case ($urandom_range(0, 4))
      0: abort_at = $urandom_range(1, 4);
      1: abort_at = estimate * $urandom_range(70, 110) / 100;
      default: abort_at = $urandom_range(1, estimate);
    endcase

    // Pulses and refused starts while idle change nothing
    if (refuse) begin
      int bad_first;
      int bad_count;
      repeat ($urandom_range(0, 3)) begin
        case ($urandom_range(0, 4))
          0: pulse(1'b0);
          1: pulse(1'b1);
          2: begin
            bad_first = $urandom_range(0, npat - 1);
            write_ctrl(ctrl_word(bad_first, 0, 1'b1), 4'b1111);
          end
          3: begin
            bad_first = $urandom_range(1, npat - 1);
            bad_count = $urandom_range(npat - bad_first + 1, 8191);
            write_ctrl(ctrl_word(bad_first, bad_count, 1'b1), 4'b1111);
          end
          default: begin
            allow = 1'b0;
            write_ctrl(ctrl_word(first, count, 1'b1), start_strobes(first, count));
            allow = 1'b1;
          end
        endcase
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
      // A write without the start bit changes the fields only
      write_ctrl(ctrl_word($urandom_range(0, 4095), $urandom_range(0, 8191), 1'b0),
                 4'($urandom));
    end

    next_ctx = 1'($urandom);
    write_ctrl(ctrl_word(first, count, 1'b1), start_strobes(first, count));
    if (!busy) begin
      fail($sformatf("start of F %0d K %0d not accepted", first, count));
      return;
    end
    started = cyc;
    budget = 0;
    while (busy) begin
      @(negedge clk);
      if (!busy) break;
      budget++;
      if (budget > 20 * estimate + 200) $fatal(1, "watchdog: run of F %0d K %0d", first, count);
      if (aborting && budget == abort_at) begin
        if (by_run) run_set = 1'b1;
        else dp_flush = 1'b1;
        @(negedge clk);
        run_set  = 1'b0;
        dp_flush = 1'b0;
        continue;
      end
      if ($urandom_range(0, 99) < read_pct) begin
        record_pop = 1'b1;
        @(negedge clk);
        record_pop = 1'b0;
      end else if ($urandom_range(0, 999) < busy_write_pct) begin
        int bad_first = $urandom_range(0, npat - 1);
        int bad_count = $urandom_range(1, npat - bad_first);
        ctrl_write   = 1'b1;
        write_data   = ctrl_word(bad_first, bad_count, $urandom_range(0, 3) != 0);
        write_strobe = 4'($urandom);
        @(negedge clk);
        ctrl_write   = 1'b0;
        write_strobe = '0;
      end
    end
    @(negedge clk);
    if (run_open) fail("run not closed by the monitor");
    if (!st_aborted && !st_done) fail("run ended with neither done nor aborted");
    if (!aborting && !st_done) fail("run aborted with no abort");
    if (st_done && !aborting) begin
      total_checks += nonzero.size();
      total_skipped += count - nonzero.size();
      total_cycles += run_end_cycle - run_start_cycle - 1;
      total_fired_others += fired_others;
    end

    // Busy stays low, and the FIFO holds a prefix of the records below the current address
    repeat ($urandom_range(0, 4)) begin
      @(negedge clk);
      if (busy || tree_valid || copy_rd_en) fail("activity after the end of the run");
    end
    if (refuse && $urandom_range(0, 1)) begin
      // A refused start leaves the records in place
      write_ctrl(ctrl_word(first, 0, 1'b1), 4'b1111);
    end
    drain();
    begin
      int total = records_below[run_outcome_current];
      if (records_read > total) fail("more records than the range has");
      if (records_read < total && !st_lost) fail("records missing and lost clear");
      if (records_read == total && st_lost) fail("lost set with every record read");
      if (records_read_busy == 0 && records_read != (total < RECORDS ? total : RECORDS))
        fail($sformatf("%0d records kept of %0d, expected %0d", records_read, total,
                       total < RECORDS ? total : RECORDS));
      if (st_lost) lost_runs++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sessions=%d", sessions)) sessions = 10;
    if (!$value$plusargs("zero=%d", zero_pct)) zero_pct = 0;
    if (!$value$plusargs("dup=%d", dup_pct)) dup_pct = 0;
    if (!$value$plusargs("upsets=%d", upsets)) upsets = 0;
    if (!$value$plusargs("clones=%d", clones)) clones = 0;
    if (!$value$plusargs("reads=%d", read_pct)) read_pct = 0;
    if (!$value$plusargs("aborts=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("abort_kind=%d", abort_kind)) abort_kind = 0;
    if (!$value$plusargs("busy_writes=%d", busy_write_pct)) busy_write_pct = 0;
    if (!$value$plusargs("refuse=%d", refuse)) refuse = 0;
    if (!$value$plusargs("gaps=%d", gap_pct)) gap_pct = 20;
    full_first  = $test$plusargs("full");
    penc_timing = $test$plusargs("penc");
    regen       = $test$plusargs("regen");
    saturate    = $test$plusargs("saturate");
    formal_build       = $test$plusargs("formal_build");
    npat        = formal_build ? SMALL_PATTERNS : NPAT;
    void'($urandom(seed));

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy || status_value != 0 || record_value != 0 || errors_value != 0 || ctrl_value != 0)
      fail("registers not 0 after the reset");
    make_patterns();

    for (int s = 0; s < sessions; s++) begin
      if (regen && s > 0) make_patterns();
      session(s);
      repeat ($urandom_range(0, 5)) @(negedge clk);
    end

    $display("%0d runs, %0d aborted, %0d done at the abort, %0d with lost, %0d saturated, %0d upsets",
             outcome_count, aborted_count, done_at_abort_count, lost_runs, saturated_runs,
             upsets_done);
    if (saturate && saturated_runs == 0) fail("no run saturated the error count");
    if (total_checks > 0) begin
      $display("finished runs: %0d checks, %0d skipped, %0d other fired, %0d cycles",
               total_checks, total_skipped, total_fired_others, total_cycles);
      $display("cycles per checked address: %0.2f", real'(total_cycles) / real'(total_checks));
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
