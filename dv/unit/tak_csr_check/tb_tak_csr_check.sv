// Check-pattern sequencer testbench: fired addresses from a stand-in for tak_penc, CHECK_RESULT pops
// at varying pace, and what was read compared with the ascending address list
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_csr_check;

  localparam LAYERS = `TAK_LAYERS;
  localparam PATTERNS = 4096;
  localparam RESULTS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush = 1'b0;
  logic start = 1'b0;
  logic [LAYERS-1:0] start_mask = '0;
  logic [LAYERS*`TAK_SS_W-1:0] words = '0;
  logic next_ctx = 1'b0;
  logic busy;
  logic done;
  logic [12:0] count;
  logic overflow;
  logic tree_valid;
  logic [`TAK_KIND_W-1:0] tree_kind;
  logic [LAYERS-1:0] tree_lane_valid;
  logic [LAYERS*`TAK_SL_W-1:0] tree_data;
  logic road_valid = 1'b0;
  logic [`TAK_ROAD_W-1:0] road = '0;
  logic road_done = 1'b0;
  logic result_pop = 1'b0;
  logic result_valid;
  logic [`TAK_ROAD_W-1:0] result_road;

  always #1.389 clk = ~clk;

  tak_csr_check dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .start          (start),
      .start_mask     (start_mask),
      .words          (words),
      .next_ctx       (next_ctx),
      .busy           (busy),
      .done           (done),
      .count          (count),
      .overflow       (overflow),
      .tree_valid     (tree_valid),
      .tree_kind      (tree_kind),
      .tree_lane_valid(tree_lane_valid),
      .tree_data      (tree_data),
      .road_valid     (road_valid),
      .road           (road),
      .road_done      (road_done),
      .result_pop     (result_pop),
      .result_valid   (result_valid),
      .result_road    (result_road)
  );

  int errors = 0;
  int sessions = 20;
  int flushes = 0;
  int max_cycles = 2000000;
  int cycle = 0;

  // Session state shared with the monitors
  int fired_list[$];
  int popped[$];
  int overflow_pulses = 0;
  int fed = 0;
  bit reopened = 0;
  bit pop_after_overflow = 0;

  // Outcome totals
  int overflowed_sessions = 0;
  int reopened_sessions = 0;
  int flushed_sessions = 0;
  int complete_sessions = 0;

  // Reader pace: percent of cycles with a pop, and whether pops wait for the first overflow
  int read_percent = 0;
  bit wait_full = 0;
  bit seen_full = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Pops and overflow pulses as the block sees them at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (result_pop && result_valid) begin
        popped.push_back(int'(result_road));
        if (overflow_pulses > 0) pop_after_overflow = 1;
      end
      if (overflow) overflow_pulses++;
      if (road_valid && busy && pop_after_overflow) reopened = 1;
      if (overflow) seen_full = 1;
    end
  end

  // Reader, driven between edges
  always @(negedge clk) begin
    result_pop <= rst_n && (!wait_full || seen_full) && chance(read_percent);
  end

  function automatic void make_list(int fired);
    int picked[int];
    fired_list.delete();
    if (fired * 2 > PATTERNS) begin
      int skip = PATTERNS - fired;
      for (int a = 0; a < PATTERNS; a++) picked[a] = 1;
      while (skip > 0) begin
        int a = $urandom_range(PATTERNS - 1);
        if (picked.exists(a)) begin
          picked.delete(a);
          skip--;
        end
      end
    end else begin
      while (picked.size() < fired) picked[$urandom_range(PATTERNS-1)] = 1;
    end
    foreach (picked[a]) fired_list.push_back(a);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick_fired();
    int pick = $urandom_range(9);
    case (pick)
      0: return $urandom_range(0, 3);
      1: return $urandom_range(RESULTS - 2, RESULTS + 2);
      2: return $urandom_range(4, RESULTS - 3);
      3: return PATTERNS;
      default: return $urandom_range(RESULTS + 3, 1500);
    endcase
  endfunction

  // One check: start, the fired addresses at a random rate with road_done at or after the last,
  // then every stored address popped. Inputs change at the falling edge.
  task automatic run_check(int session, bit with_flush);
    int fired = pick_fired();
    int rate = $urandom_range(20, 100);
    int flush_at = -1;
    bit flushed = 0;
    int pace = $urandom_range(2);

    make_list(fired);
    popped.delete();
    overflow_pulses = 0;
    fed = 0;
    reopened = 0;
    pop_after_overflow = 0;
    seen_full = 0;
    case (pace)
      0: begin
        read_percent = 0;
        wait_full = 0;
      end
      1: begin
        read_percent = $urandom_range(5, 60);
        wait_full = 0;
      end
      default: begin
        read_percent = $urandom_range(30, 100);
        wait_full = 1;
      end
    endcase
    if (with_flush && fired > 0) flush_at = $urandom_range(0, fired - 1);

    @(negedge clk);
    if (busy) begin
      errors++;
      $display("ERROR: session %0d: busy before the start", session);
    end
    start = 1'b1;
    start_mask = LAYERS'($urandom_range(1, 255));
    words = {$urandom(), $urandom(), $urandom(), $urandom()};
    next_ctx = 1'($urandom_range(1));
    @(negedge clk);
    start = 1'b0;
    repeat ($urandom_range(3, 8)) @(negedge clk);

    // Fired addresses
    for (int i = 0; i < fired; i++) begin
      while (!chance(
          rate
      )) begin
        road_valid = 1'b0;
        road_done  = 1'b0;
        @(negedge clk);
      end
      road_valid = 1'b1;
      road = `TAK_ROAD_W'(fired_list[i]);
      road_done = (i == fired - 1) && ($urandom_range(1) == 0);
      fed++;
      if (i == flush_at) begin
        dp_flush = 1'b1;
        flushed  = 1;
      end
      @(negedge clk);
      dp_flush = 1'b0;
      if (flushed) break;
    end
    if (!flushed && !road_done) begin
      road_valid = 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
      road_done = 1'b1;
      @(negedge clk);
    end
    road_valid = 1'b0;
    road_done  = 1'b0;

    // End of the check, then every stored address read
    while (busy) @(negedge clk);
    read_percent = 100;
    wait_full = 0;
    repeat (2) @(negedge clk);
    while (result_valid) @(negedge clk);
    read_percent = 0;
    repeat (2) @(negedge clk);

    // What was read is the start of the address list
    foreach (popped[i]) begin
      if (i >= fired_list.size() || popped[i] != fired_list[i]) begin
        errors++;
        $display("ERROR: session %0d: read %0d gives address %0d, expected %0d (%0d fired, %0s)",
                 session, i, popped[i], i < fired_list.size() ? fired_list[i] : -1, fired,
                 flushed ? "flushed" : "complete");
        break;
      end
    end
    if (flushed) begin
      flushed_sessions++;
      if (done || int'(count) > fed || popped.size() > int'(count)) begin
        errors++;
        $display("ERROR: session %0d: flushed with done %0d, count %0d, %0d fed, %0d read",
                 session, done, count, fed, popped.size());
      end
    end else begin
      complete_sessions++;
      if (!done || int'(count) != fired) begin
        errors++;
        $display("ERROR: session %0d: done %0d with count %0d, expected done with %0d", session,
                 done, count, fired);
      end
      // Every address is stored unless one found the FIFO full, which needs a full FIFO
      if (overflow_pulses > 0 ? (popped.size() < RESULTS || popped.size() >= fired) : popped.size() != fired) begin
        errors++;
        $display("ERROR: session %0d: %0d fired, %0d read, %0d overflow pulses", session, fired,
                 popped.size(), overflow_pulses);
      end
    end
    if (overflow_pulses > 0) overflowed_sessions++;
    if (reopened) reopened_sessions++;
    $display("session %0d: %0d fired, rate %0d%%, %0d read, %0d overflow pulses%0s%0s", session,
             fired, rate, popped.size(), overflow_pulses,
             reopened ? ", read again after the overflow" : "", flushed ? ", flushed" : "");
  endtask

  initial begin
    if (!$value$plusargs("sessions=%d", sessions)) sessions = 20;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;

    // One edge of reset from random state
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (busy || done || count != 0 || result_valid) begin
      errors++;
      $display("ERROR: busy %0d, done %0d, count %0d, result valid %0d after the reset", busy,
               done, count, result_valid);
    end

    for (int s = 0; s < sessions; s++) run_check(s, flushes > 0 && (s % 3 == 2));

    $display("%0d complete, %0d flushed, %0d overflowed, %0d read again after an overflow",
             complete_sessions, flushed_sessions, overflowed_sessions, reopened_sessions);
    if (errors == 0 && overflowed_sessions > 0 && reopened_sessions > 0 && (flushes == 0 || flushed_sessions > 0))
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
