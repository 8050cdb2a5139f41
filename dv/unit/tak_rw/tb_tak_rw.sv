// Road warrior unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_rw;

  localparam ITEM_W = `TAK_KIND_W + `TAK_ROAD_ITEM_W;
  localparam NPAT = 4096;
  localparam REDUCED_WINDOW = 4;

  typedef logic [ITEM_W-1:0] item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;

  // rw registers the flush from its next value, and the checks use this copy
  logic dp_flush = 1'b0;
  always @(posedge clk) dp_flush <= rst_n && dp_flush_next;
  logic idle;
  logic pat_wr_en = 1'b0;
  logic [`TAK_ROAD_W-1:0] pat_wr_addr = '0;
  logic [`TAK_PATTERN_W-1:0] pat_wr_data = '0;
  logic pe_valid = 1'b0;
  logic pe_ready;
  logic [`TAK_KIND_W-1:0] pe_kind = '0;
  logic [`TAK_ROAD_ITEM_W-1:0] pe_data = '0;
  logic rc_valid;
  logic rc_ready = 1'b0;
  logic [`TAK_KIND_W-1:0] rc_kind;
  logic [`TAK_ROAD_ITEM_W-1:0] rc_data;
  logic rm_valid;
  logic rm_ready = 1'b0;
  logic [`TAK_KIND_W-1:0] rm_kind;
  logic [`TAK_ROAD_ITEM_W-1:0] rm_data;

  // The product window and the reduced window of the layout partition. A run drives one of
  // them (+window=4 picks the reduced one) and holds the other idle.
  bit reduced = 1'b0;
  logic [1:0] dut_idle;
  logic [1:0] dut_pe_ready;
  logic [1:0] dut_rc_valid;
  logic [1:0] dut_rm_valid;
  logic [`TAK_KIND_W-1:0] dut_rc_kind[2];
  logic [`TAK_KIND_W-1:0] dut_rm_kind[2];
  logic [`TAK_ROAD_ITEM_W-1:0] dut_rc_data[2];
  logic [`TAK_ROAD_ITEM_W-1:0] dut_rm_data[2];
  logic [1:0] dut_walk_busy;
  logic [`TAK_PATTERN_W-1:0] dut_copy_rd_data[2];

  tak_rw dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle       (dut_idle[0]),
      .walk_busy  (dut_walk_busy[0]),
      .pat_wr_en  (pat_wr_en),
      .pat_wr_addr(pat_wr_addr),
      .pat_wr_data(pat_wr_data),
      // The self-test port stays idle here
      .copy_rd_en  (1'b0),
      .copy_rd_addr('0),
      .copy_rd_data(dut_copy_rd_data[0]),
      .pe_valid   (pe_valid && !reduced),
      .pe_ready   (dut_pe_ready[0]),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .rc_valid   (dut_rc_valid[0]),
      .rc_ready   (rc_ready && !reduced),
      .rc_kind    (dut_rc_kind[0]),
      .rc_data    (dut_rc_data[0]),
      .rm_valid   (dut_rm_valid[0]),
      .rm_ready   (rm_ready && !reduced),
      .rm_kind    (dut_rm_kind[0]),
      .rm_data    (dut_rm_data[0])
  );

  tak_rw #(
      .WINDOW(REDUCED_WINDOW)
  ) dut_reduced (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle       (dut_idle[1]),
      .walk_busy  (dut_walk_busy[1]),
      .pat_wr_en  (pat_wr_en),
      .pat_wr_addr(pat_wr_addr),
      .pat_wr_data(pat_wr_data),
      // The self-test port stays idle here
      .copy_rd_en  (1'b0),
      .copy_rd_addr('0),
      .copy_rd_data(dut_copy_rd_data[1]),
      .pe_valid   (pe_valid && reduced),
      .pe_ready   (dut_pe_ready[1]),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .rc_valid   (dut_rc_valid[1]),
      .rc_ready   (rc_ready && reduced),
      .rc_kind    (dut_rc_kind[1]),
      .rc_data    (dut_rc_data[1]),
      .rm_valid   (dut_rm_valid[1]),
      .rm_ready   (rm_ready && reduced),
      .rm_kind    (dut_rm_kind[1]),
      .rm_data    (dut_rm_data[1])
  );

  assign idle     = dut_idle[reduced];
  assign pe_ready = dut_pe_ready[reduced];
  assign rc_valid = dut_rc_valid[reduced];
  assign rc_kind  = dut_rc_kind[reduced];
  assign rc_data  = dut_rc_data[reduced];
  assign rm_valid = dut_rm_valid[reduced];
  assign rm_kind  = dut_rm_kind[reduced];
  assign rm_data  = dut_rm_data[reduced];

  // A one-bank copy beside them, with no roads and no pattern writes, for the walk at 512
  // patterns and the copy port
  localparam ONE_BANK_PATTERNS = 512;
  logic one_walk_busy;
  logic one_copy_rd_en = 1'b0;
  logic [`TAK_ROAD_W-1:0] one_copy_rd_addr = '0;
  logic [`TAK_PATTERN_W-1:0] one_copy_rd_data;
  logic one_idle;
  logic one_pe_ready;
  logic one_rc_valid;
  logic one_rm_valid;
  logic [`TAK_KIND_W-1:0] one_rc_kind;
  logic [`TAK_KIND_W-1:0] one_rm_kind;
  logic [`TAK_ROAD_ITEM_W-1:0] one_rc_data;
  logic [`TAK_ROAD_ITEM_W-1:0] one_rm_data;

  tak_rw #(
      .NUM_BANKS    (1),
      .BANK_PATTERNS(ONE_BANK_PATTERNS)
  ) dut_one_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle        (one_idle),
      .walk_busy   (one_walk_busy),
      .pat_wr_en   (1'b0),
      .pat_wr_addr ('0),
      .pat_wr_data ('0),
      .copy_rd_en  (one_copy_rd_en),
      .copy_rd_addr(one_copy_rd_addr),
      .copy_rd_data(one_copy_rd_data),
      .pe_valid    (1'b0),
      .pe_ready    (one_pe_ready),
      .pe_kind     ('0),
      .pe_data     ('0),
      .rc_valid    (one_rc_valid),
      .rc_ready    (1'b1),
      .rc_kind     (one_rc_kind),
      .rc_data     (one_rc_data),
      .rm_valid    (one_rm_valid),
      .rm_ready    (1'b1),
      .rm_kind     (one_rm_kind),
      .rm_data     (one_rm_data)
  );

  always #1 clk = ~clk;

  // Settings
  int seed;
  int num_events;
  int valid_pct;
  int rc_pct;
  int rm_pct;
  int stall_pct;
  int flush_events;
  int max_roads;
  int min_rate_x1000;
  int stride;
  int resets;
  int window;

  // Pattern copy kept by the testbench
  logic [`TAK_PATTERN_W-1:0] pattern[NPAT];

  // Stimulus and expected streams
  item_t in_q[$];
  item_t rc_q[$];
  item_t rm_q[$];
  int errors = 0;
  int events_sent = 0;
  int events_done = 0;
  int roads_in = 0;
  int roads_dropped = 0;
  int items_in = 0;
  longint cycle = 0;
  longint first_in = -1;
  longint last_in = 0;

  function automatic item_t mk(logic [1:0] kind, logic [`TAK_ROAD_ITEM_W-1:0] data);
    return {kind, data};
  endfunction

  function automatic logic [`TAK_LWORD_W-1:0] word_of(int addr, int l);
    return pattern[addr][`TAK_LWORD_W*l+:`TAK_LWORD_W];
  endfunction

  // F(a) is a subset of F(b): every bitmap layer of a is in b with the same word
  function automatic bit fired_subset(int ra, logic [7:0] ba, int rb, logic [7:0] bb);
    for (int l = 0; l < 8; l++) begin
      if (ba[l]) begin
        if (!bb[l]) return 0;
        if (word_of(ra, l) != word_of(rb, l)) return 0;
      end
    end
    return 1;
  endfunction

  // Patterns come in families of 32 addresses that share a base word per layer.
  // Each layer word is the base or one of two variants, so subsets and equal
  // fired sets are common between nearby roads.
  // With a stride, patterns repeat every stride addresses and roads take every
  // address, so the only related roads are a multiple of the stride apart.
  task automatic load_patterns();
    logic [`TAK_LWORD_W-1:0] base[8];
    for (int a = 0; a < NPAT; a++) begin
      if (stride > 0) begin
        if (a < stride) begin
          for (int l = 0; l < 8; l++) pattern[a][`TAK_LWORD_W*l+:`TAK_LWORD_W] = $urandom;
        end else begin
          pattern[a] = pattern[a%stride];
        end
        continue;
      end
      if (a % 32 == 0) begin
        for (int l = 0; l < 8; l++) base[l] = $urandom;
      end
      for (int l = 0; l < 8; l++) begin
        int r = $urandom_range(0, 99);
        logic [`TAK_LWORD_W-1:0] w = base[l];
        if (r >= 92) w = w ^ 18'h00001;
        else if (r >= 85) w = w ^ 18'h20000;
        pattern[a][`TAK_LWORD_W*l+:`TAK_LWORD_W] = w;
      end
    end
    write_patterns();
  endtask

  // The copy walk after every port reset clears the copy, so the patterns are written once it
  // has ended, and again after each reset
  task automatic write_patterns();
    while (dut_walk_busy != 2'b00) @(posedge clk);
    for (int a = 0; a < NPAT; a++) begin
      @(posedge clk);
      pat_wr_en   <= 1'b1;
      pat_wr_addr <= a[`TAK_ROAD_W-1:0];
      pat_wr_data <= pattern[a];
    end
    @(posedge clk);
    pat_wr_en <= 1'b0;
  endtask

  function automatic logic [7:0] pick_bitmap();
    int r = $urandom_range(0, 9);
    case (r)
      0, 1: return 8'hFF;
      2: return 8'h7F;
      3: return 8'hFE;
      4: return 8'h3F;
      5: return 8'hEF;
      default: begin
        logic [7:0] b;
        do b = $urandom; while ($countones(b) < 3);
        return b;
      end
    endcase
  endfunction

  function automatic int pick_road_count();
    int r = $urandom_range(0, 99);
    if (r < 8) return 0;
    if (r < 16) return 1;
    if (r < 26) return $urandom_range(2, 5);
    if (r < 36) return window - 1;
    if (r < 46) return window;
    if (r < 52) return window + 1;
    if (r < 60) return 2 * window - 1 + $urandom_range(0, 2);
    return $urandom_range(2, max_roads);
  endfunction

  // Reference road warrior, written from the pairwise rule
  task automatic make_event(int tag);
    int n = pick_road_count();
    int road[$];
    logic [7:0] bmap[$];
    bit dropped[$];
    int addr = $urandom_range(0, NPAT - 1);
    int kept = 0;
    logic [`TAK_ROAD_ITEM_W-1:0] hdr = '0;
    logic [`TAK_ROAD_ITEM_W-1:0] trl = '0;

    for (int i = 0; i < n; i++) begin
      if (addr >= NPAT) break;
      road.push_back(addr);
      bmap.push_back(pick_bitmap());
      addr += stride > 0 ? 1 : $urandom_range(1, 3);
    end
    n = road.size();
    for (int i = 0; i < n; i++) begin
      bit d = 0;
      for (int q = 0; q < n; q++) begin
        if (q == i || q < i - (window - 1) || q > i + (window - 1)) continue;
        if (fired_subset(
                road[i], bmap[i], road[q], bmap[q]
            ) && (!fired_subset(
                road[q], bmap[q], road[i], bmap[i]
            ) || q < i))
          d = 1;
      end
      dropped.push_back(d);
    end

    hdr[63:0] = {$urandom, $urandom};
    hdr[`TAK_D_TAG] = tag[7:0];
    trl[`TAK_TRL_W-1:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    in_q.push_back(mk(`TAK_K_HDR, hdr));
    rc_q.push_back(mk(`TAK_K_HDR, hdr));
    rm_q.push_back(mk(`TAK_K_HDR, hdr));
    for (int i = 0; i < n; i++) begin
      logic [`TAK_ROAD_ITEM_W-1:0] d = '0;
      d[`TAK_RI_ROAD]   = road[i][`TAK_ROAD_W-1:0];
      d[`TAK_RI_BITMAP] = bmap[i];
      in_q.push_back(mk(`TAK_K_DATA, d));
      if (!dropped[i]) begin
        logic [`TAK_ROAD_ITEM_W-1:0] c = d;
        c[`TAK_RI_WORDS] = pattern[road[i]];
        rc_q.push_back(mk(`TAK_K_DATA, c));
        kept++;
      end else begin
        roads_dropped++;
      end
      d[`TAK_RI_DROPPED] = dropped[i];
      rm_q.push_back(mk(`TAK_K_DATA, d));
    end
    in_q.push_back(mk(`TAK_K_TRL, trl));
    trl[`TAK_T_ROADS_KEPT] = kept[12:0];
    rc_q.push_back(mk(`TAK_K_TRL, trl));
    rm_q.push_back(mk(`TAK_K_TRL, trl));
  endtask

  // Watchdog
  longint budget;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget)
      $fatal(1, "watchdog: %0d cycles, %0d of %0d events done", cycle, events_done, num_events);
  end

  // Copy walk length: walk_busy falls at the N-th edge after the first edge with rst_n high
  // (Tacking-AM design, section Bank self-test, tak_rw), so it is seen high at N + 1 edges.
  // N is 4,096 for the two product windows and 512 for the one-bank copy.
  int walk_edges[2] = '{-1, -1};
  always @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      int expected;
      bit busy;
      expected = (w == 0) ? NPAT : ONE_BANK_PATTERNS;
      busy = (w == 0) ? (dut_walk_busy != 2'b00) : one_walk_busy;
      if (!rst_n) begin
        walk_edges[w] <= 0;
      end else if (walk_edges[w] >= 0) begin
        if (busy) begin
          walk_edges[w] <= walk_edges[w] + 1;
        end else begin
          if (walk_edges[w] != expected + 1) begin
            $error("copy walk of %0d patterns ended %0d cycles after the reset", expected,
                   walk_edges[w] - 1);
            errors++;
          end
          walk_edges[w] <= -1;
        end
      end
    end
  end

  // After each walk the one-bank copy reads 0 at every address of the build, one cycle after
  // the read
  int one_read = -1;
  bit one_check = 0;
  int one_check_addr = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      one_read <= 0;
      one_copy_rd_en <= 1'b0;
      one_check <= 0;
    end else begin
      one_check <= one_copy_rd_en;
      one_check_addr <= one_copy_rd_addr;
      if (one_check && one_copy_rd_data !== '0) begin
        $error("one-bank copy reads %h at %0d after the walk", one_copy_rd_data, one_check_addr);
        errors++;
      end
      if (one_read >= 0 && !one_walk_busy) begin
        one_copy_rd_en   <= (one_read < ONE_BANK_PATTERNS);
        one_copy_rd_addr <= one_read[`TAK_ROAD_W-1:0];
        one_read         <= (one_read < ONE_BANK_PATTERNS) ? one_read + 1 : -1;
      end
    end
  end

  // Event framing of both outputs
  bit rc_in_event = 0;
  bit rm_in_event = 0;

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      if (rc_valid && rc_ready) begin
        item_t got, exp;
        got = {rc_kind, rc_data};
        if (rc_q.size() == 0) begin
          $error("RC: unexpected item %h", got);
          errors++;
        end else begin
          exp = rc_q.pop_front();
          if (got !== exp) begin
            $error("RC mismatch at cycle %0d\n  got %h\n  exp %h", cycle, got, exp);
            errors++;
          end
        end
      end
      if (rm_valid && rm_ready) begin
        item_t got, exp;
        got = {rm_kind, rm_data};
        if (rm_q.size() == 0) begin
          $error("RM: unexpected item %h", got);
          errors++;
        end else begin
          exp = rm_q.pop_front();
          if (got !== exp) begin
            $error("RM mismatch at cycle %0d\n  got %h\n  exp %h", cycle, got, exp);
            errors++;
          end
          if (rm_kind == `TAK_K_TRL) events_done++;
        end
      end
    end
  end

  // Output readiness, with occasional long stalls
  int rc_stall = 0;
  int rm_stall = 0;
  always @(posedge clk) begin
    if (rc_stall > 0) rc_stall <= rc_stall - 1;
    else if ($urandom_range(0, 999) < stall_pct) rc_stall <= $urandom_range(20, 200);
    if (rm_stall > 0) rm_stall <= rm_stall - 1;
    else if ($urandom_range(0, 999) < stall_pct) rm_stall <= $urandom_range(20, 200);
    rc_ready <= (rc_stall == 0) && ($urandom_range(0, 99) < rc_pct);
    rm_ready <= (rm_stall == 0) && ($urandom_range(0, 99) < rm_pct);
  end

  // Input driver; a flush abandons the event being sent and everything in flight
  bit driving = 0;
  bit flush_req = 0;
  bit flush_done = 0;
  bit check_idle = 0;
  bit reset_req = 0;
  bit reset_clear = 0;
  int reset_left = 0;
  always @(posedge clk) begin
    if (check_idle) begin
      check_idle <= 0;
      if (!idle) begin
        $error("idle low after flush");
        errors++;
      end
    end
    if (dp_flush_next) begin
      dp_flush_next <= 1'b0;
    end else if (dp_flush) begin
      in_q.delete();
      rc_q.delete();
      rm_q.delete();
      flush_done = 1;
      check_idle <= 1;
    end else if (flush_req) begin
      flush_req = 0;
      dp_flush_next <= 1'b1;
      pe_valid <= 1'b0;
    end else if (reset_req) begin
      // Port reset in the middle of traffic
      reset_req = 0;
      rst_n <= 1'b0;
      pe_valid <= 1'b0;
      reset_left = $urandom_range(2, 6);
    end else if (reset_left > 0) begin
      if (reset_clear && (rc_valid || rm_valid)) begin
        $error("output valid during reset");
        errors++;
      end
      if (!reset_clear) begin
        in_q.delete();
        rc_q.delete();
        rm_q.delete();
        reset_clear = 1;
      end
      reset_left--;
      if (reset_left == 0) begin
        // Roads wait until the walk has ended and the patterns are written again
        rst_n <= 1'b1;
        driving = 0;
      end
    end else if (driving) begin
      if (pe_valid && pe_ready) begin
        items_in++;
        if (pe_kind == `TAK_K_DATA) roads_in++;
        if (first_in < 0) first_in = cycle;
        last_in = cycle;
      end
      if (!pe_valid || pe_ready) begin
        if (in_q.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          item_t it;
          it = in_q.pop_front();
          pe_valid <= 1'b1;
          pe_kind  <= it[ITEM_W-1-:2];
          pe_data  <= it[`TAK_ROAD_ITEM_W-1:0];
        end else begin
          pe_valid <= 1'b0;
        end
      end
    end
  end

  // Input items of an event are generated one event ahead of the driver
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", num_events)) num_events = 200;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 80;
    if (!$value$plusargs("rc=%d", rc_pct)) rc_pct = 80;
    if (!$value$plusargs("rm=%d", rm_pct)) rm_pct = 80;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 2;
    if (!$value$plusargs("flushes=%d", flush_events)) flush_events = 0;
    if (!$value$plusargs("max_roads=%d", max_roads)) max_roads = 300;
    if (!$value$plusargs("min_rate=%d", min_rate_x1000)) min_rate_x1000 = 0;
    if (!$value$plusargs("stride=%d", stride)) stride = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("window=%d", window)) window = `TAK_RW_WINDOW;
    if (window != `TAK_RW_WINDOW && window != REDUCED_WINDOW)
      $fatal(1, "no DUT at window %0d", window);
    reduced = (window == REDUCED_WINDOW);
    void'($urandom(seed));
    budget = 20000 + num_events * 3000;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (pe_ready || rc_valid || rm_valid) begin
      // The input FIFO may raise ready right after reset, outputs must stay low
      if (rc_valid || rm_valid) begin
        $error("output valid right after reset");
        errors++;
      end
    end
    load_patterns();
    repeat (3) @(posedge clk);
    driving = 1;

    for (int e = 0; e < num_events; e++) begin
      while (in_q.size() > 400) @(posedge clk);
      make_event(e);
      events_sent++;
      if (flush_events > 0 && e > 0 && (e % (num_events / (flush_events + 1))) == 0) begin
        repeat ($urandom_range(0, 300)) @(posedge clk);
        flush_done = 0;
        flush_req  = 1;
        wait (flush_done);
      end
      if (resets > 0 && e > 0 && (e % (num_events / (resets + 1))) == num_events / (resets + 1) / 2) begin
        repeat ($urandom_range(0, 300)) @(posedge clk);
        reset_clear = 0;
        reset_req   = 1;
        wait (reset_clear);
        wait (rst_n);
        write_patterns();
        repeat (3) @(posedge clk);
        driving = 1;
      end
    end

    while ((rc_q.size() > 0 || rm_q.size() > 0 || in_q.size() > 0 || pe_valid) && errors == 0)
    @(posedge clk);
    repeat (10) @(posedge clk);
    if (!idle) begin
      $error("idle low at the end");
      errors++;
    end

    $display("roads in %0d, dropped %0d, events done %0d", roads_in, roads_dropped, events_done);
    if (last_in > first_in) begin
      real rate;
      rate = real'(items_in) / real'(last_in - first_in + 1);
      $display("throughput: %0.3f items per cycle (%0d items, %0d roads, %0d cycles)", rate,
               items_in, roads_in, last_in - first_in + 1);
      if (rate * 1000.0 < real'(min_rate_x1000)) begin
        $error("throughput below %0d/1000 items per cycle", min_rate_x1000);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
