// Superstrip map testbench: random tables and hits against a model of the mapping rule
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_ssmap;

  localparam LAYERS = `TAK_LAYERS;
  localparam LATENCY = 4;
  // Items are driven at the falling edge before the rising edge that takes them
  localparam CHECK_DELAY = LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;
  logic dp_flush = 1'b0;
  logic ig_valid = 1'b0;
  logic [1:0] ig_kind = '0;
  logic [LAYERS-1:0] ig_lane_valid = '0;
  logic [LAYERS*24-1:0] ig_data = '0;
  logic mt_wr_en = 1'b0;
  logic [10:0] mt_wr_addr = '0;
  logic [53:0] mt_wr_data = '0;
  logic sm_valid;
  logic [1:0] sm_kind;
  logic [LAYERS-1:0] sm_lane_valid;
  logic [LAYERS*32-1:0] sm_data;
  logic idle;

  always #1.389 clk = ~clk;

  tak_ssmap dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .ig_valid     (ig_valid),
      .ig_kind      (ig_kind),
      .ig_lane_valid(ig_lane_valid),
      .ig_data      (ig_data),
      .mt_wr_en     (mt_wr_en),
      .mt_wr_addr   (mt_wr_addr),
      .mt_wr_data   (mt_wr_data),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .idle         (idle)
  );

  // Model table
  logic [53:0] table_entry[0:2047];

  typedef struct {
    logic         valid;
    logic [1:0]   kind;
    logic [7:0]   lanes;
    logic [255:0] data;
    int           in_cycle;
  } item_t;

  item_t expected[$];

  int errors = 0;
  int checked_items = 0;
  int checked_hits = 0;
  int count_stored = 0;
  int count_out_sector = 0;
  int count_range = 0;
  int count_invalid = 0;
  int full_rate_cycles = 0;
  int full_rate_lanes = 0;
  int seed;
  int events;
  int max_cycles;

  // Event state of the model
  int ev_hits;
  int ev_out_sector;
  bit ev_range;

  // Cycle number from the time, so that every process reads the same value at an edge
  function automatic int now();
    return int'($floor(($realtime + 0.5) / 2.778));
  endfunction


  // Watchdog
  always @(posedge clk) begin
    if (now() > max_cycles) $fatal(1, "watchdog: %0d cycles", now());
  end

  function automatic logic [53:0] random_entry();
    logic [53:0] e;
    int r;
    e = '0;
    e[`TAK_MT_VALID] = ($urandom_range(99) < 85);
    e[`TAK_MT_IN_SECTOR] = ($urandom_range(99) < 80);
    r = $urandom_range(9);
    case (r)
      0: e[`TAK_MT_ORIGIN] = 16'h8000;
      1: e[`TAK_MT_ORIGIN] = 16'h7FFF;
      2: e[`TAK_MT_ORIGIN] = 16'h0000;
      default: e[`TAK_MT_ORIGIN] = $urandom();
    endcase
    e[`TAK_MT_SHIFT] = $urandom_range(15);
    e[`TAK_MT_BASE] = $urandom();
    r = $urandom_range(9);
    case (r)
      0: e[`TAK_MT_COUNT] = 16'd0;
      1: e[`TAK_MT_COUNT] = 16'hFFFF;
      2: e[`TAK_MT_COUNT] = 16'd1;
      default: e[`TAK_MT_COUNT] = $urandom_range(4000);
    endcase
    return e;
  endfunction

  // Coordinate picked around the interesting points of an entry
  function automatic logic [15:0] random_coord(logic [53:0] e);
    int origin;
    int span;
    int r;
    origin = $signed(e[`TAK_MT_ORIGIN]);
    span = int'(e[`TAK_MT_COUNT]) << e[`TAK_MT_SHIFT];
    r = $urandom_range(11);
    case (r)
      0: return 16'h8000;
      1: return 16'h7FFF;
      2: return 16'(origin);
      3: return 16'(origin - 1);
      4: return 16'(origin + span - 1);
      5: return 16'(origin + span);
      6: return 16'(origin + span - (1 << e[`TAK_MT_SHIFT]));
      7: return 16'(origin + $urandom_range(span > 0 ? span - 1 : 0));
      default: return $urandom();
    endcase
  endfunction

  // Mapping rule: 0 stored, 1 out of sector, 2 range flag
  function automatic int map_hit(int layer, logic [23:0] lane, output logic [15:0] ss);
    logic [53:0] e;
    int offset;
    int strip;
    e  = table_entry[layer*256+lane[23:16]];
    ss = '0;
    if (!e[`TAK_MT_VALID]) return 2;
    if (!e[`TAK_MT_IN_SECTOR]) return 1;
    offset = $signed(lane[15:0]) - $signed(e[`TAK_MT_ORIGIN]);
    if (offset < 0) return 2;
    strip = offset >> e[`TAK_MT_SHIFT];
    if (strip >= int'(e[`TAK_MT_COUNT])) return 2;
    ss = 16'(int'(e[`TAK_MT_BASE]) + strip);
    return 0;
  endfunction

  task automatic write_entry(int address, logic [53:0] e);
    @(negedge clk);
    mt_wr_en = 1'b1;
    mt_wr_addr = 11'(address);
    mt_wr_data = e;
    table_entry[address] = e;
    @(negedge clk);
    mt_wr_en = 1'b0;
  endtask

  task automatic load_tables(int fraction);
    for (int a = 0; a < 2048; a++) begin
      if ($urandom_range(99) < fraction) write_entry(a, random_entry());
    end
  endtask

  // One input item with its expected output
  bit flush_request = 0;
  bit flushed = 0;

  task automatic send(logic [1:0] kind, logic [7:0] lanes, logic [191:0] data);
    item_t x;
    logic [15:0] ss;
    int outcome;
    if (flushed) return;
    if (flush_request) begin
      // The unit sees the flush one cycle after dp_flush_next. This item, held for a second cycle
      // so that it is also on the input in the flush cycle, and the ones still inside are
      // discarded.
      @(negedge clk);
      ig_valid = 1'b1;
      ig_kind = kind;
      ig_lane_valid = (kind == `TAK_K_DATA) ? lanes : 8'h00;
      ig_data = data;
      dp_flush_next = 1'b1;
      while (expected.size() > 0 && expected[$].in_cycle >= now() - LATENCY + 1) begin
        void'(expected.pop_back());
      end
      @(negedge clk);
      dp_flush_next = 1'b0;
      @(negedge clk);
      ig_valid = 1'b0;
      ig_lane_valid = '0;
      flush_request = 0;
      flushed = 1;
      return;
    end
    x.valid = 1'b1;
    x.kind  = kind;
    x.lanes = '0;
    x.data  = '0;
    @(negedge clk);
    x.in_cycle = now();
    if (kind == `TAK_K_HDR) begin
      ev_hits = 0;
      ev_out_sector = 0;
      ev_range = 0;
      x.data[143:0] = data[143:0];
    end else if (kind == `TAK_K_DATA) begin
      for (int l = 0; l < LAYERS; l++) begin
        if (lanes[l]) begin
          outcome = map_hit(l, data[l*24+:24], ss);
          if (outcome == 0) begin
            x.lanes[l] = 1'b1;
            x.data[l*32+:32] = {ss, data[l*24+:16]};
            ev_hits++;
            count_stored++;
          end else if (outcome == 1) begin
            ev_out_sector++;
            count_out_sector++;
          end else begin
            ev_range = 1;
            count_range++;
            if (!table_entry[l*256+data[l*24+16+:8]][`TAK_MT_VALID]) count_invalid++;
          end
        end
      end
    end else begin
      x.data[143:0] = data[143:0];
      x.data[`TAK_F_SS_RANGE] = data[`TAK_F_SS_RANGE] | ev_range;
      x.data[`TAK_T_HITS] = 12'(ev_hits);
      x.data[`TAK_T_OUT_SECTOR] = 12'(ev_out_sector);
    end
    expected.push_back(x);
    ig_valid = 1'b1;
    ig_kind = kind;
    ig_lane_valid = (kind == `TAK_K_DATA) ? lanes : 8'h00;
    ig_data = data;
  endtask

  task automatic idle_bus();
    @(negedge clk);
    ig_valid = 1'b0;
    ig_lane_valid = '0;
    ig_data = {6{$urandom()}};
  endtask

  task automatic gap(int gap_percent);
    while ($urandom_range(99) < gap_percent) idle_bus();
  endtask

  // Random event; lanes pick modules that exist in the table most of the time
  task automatic send_event(int gap_percent, int lane_percent);
    logic [191:0] d;
    logic [7:0] lanes;
    int beats;
    d = {6{$urandom()}};
    send(`TAK_K_HDR, 8'h00, d);
    beats = $urandom_range(40);
    for (int b = 0; b < beats; b++) begin
      gap(gap_percent);
      lanes = '0;
      d = '0;
      for (int l = 0; l < LAYERS; l++) begin
        logic [7:0] module_id;
        if ($urandom_range(99) < lane_percent) lanes[l] = 1'b1;
        module_id = $urandom();
        d[l*24+16+:8] = module_id;
        d[l*24+:16] = random_coord(table_entry[l*256+module_id]);
      end
      if (lane_percent == 100) begin
        full_rate_cycles++;
        full_rate_lanes += 8;
      end
      send(`TAK_K_DATA, lanes, d);
    end
    gap(gap_percent);
    d = {6{$urandom()}};
    d[`TAK_T_HITS] = '0;
    d[`TAK_T_OUT_SECTOR] = '0;
    send(`TAK_K_TRL, 8'h00, d);
    idle_bus();
  endtask

  // The unit's flush, one cycle after its input
  always @(posedge clk) dp_flush <= rst_n && dp_flush_next;

  // Output check at the fixed latency
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      if (expected.size() > 0 && expected[0].in_cycle + CHECK_DELAY == now()) begin
        item_t x;
        x = expected.pop_front();
        checked_items++;
        if (!sm_valid || sm_kind != x.kind) begin
          errors++;
          $display("ERROR cycle %0d: valid %0b kind %0d, expected kind %0d", now(), sm_valid,
                   sm_kind, x.kind);
        end else if (x.kind == `TAK_K_DATA) begin
          if (sm_lane_valid != x.lanes) begin
            errors++;
            $display("ERROR cycle %0d: lanes %02h expected %02h", now(), sm_lane_valid, x.lanes);
          end
          for (int l = 0; l < LAYERS; l++) begin
            if (x.lanes[l]) begin
              checked_hits++;
              if (sm_data[l*32+:32] !== x.data[l*32+:32]) begin
                errors++;
                $display("ERROR cycle %0d lane %0d: %08h expected %08h", now(), l,
                         sm_data[l*32+:32], x.data[l*32+:32]);
              end
            end
          end
        end else if (sm_data[143:0] !== x.data[143:0]) begin
          errors++;
          $display("ERROR cycle %0d kind %0d: %036h expected %036h", now(), x.kind, sm_data[143:0],
                   x.data[143:0]);
        end
      end else if (sm_valid) begin
        errors++;
        $display("ERROR cycle %0d: unexpected output item", now());
      end
    end
  end

  initial begin
    int flushes;
    int flush_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", events)) events = 200;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    max_cycles = 200000 + events * 200;
    void'($urandom(seed));

    // After reset no entry is valid
    foreach (table_entry[a]) table_entry[a] = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Unloaded tables: every hit is a range drop
    send_event(0, 60);
    repeat (8) @(posedge clk);

    load_tables(100);
    for (int e = 0; e < events; e++) begin
      if (e == events / 2) begin
        // Reload part of the tables while idle
        repeat (LATENCY + 2) @(posedge clk);
        if (!idle) begin
          errors++;
          $display("ERROR: not idle before reload");
        end
        load_tables(30);
      end
      if (flushes > 0 && e % (events / (flushes + 1)) == events / (flushes + 1) - 1) begin
        // Flush in the middle of an event
        fork
          send_event(20, 70);
          begin
            repeat ($urandom_range(2, 30)) @(posedge clk);
            flush_request = 1;
          end
        join
        flush_request = 0;
        flushed = 0;
        repeat (LATENCY + 1) @(posedge clk);
        if (!idle) begin
          errors++;
          $display("ERROR: not idle after flush");
        end
        flush_count++;
        continue;
      end
      send_event((e % 3 == 0) ? 0 : 30, (e % 4 == 0) ? 100 : 70);
    end
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("ERROR: %0d items never came out", expected.size());
    end
    if (!idle) begin
      errors++;
      $display("ERROR: not idle at the end");
    end
    $display(
        "items %0d, hits checked %0d (stored %0d, out of sector %0d, range %0d of which invalid %0d)",
        checked_items, checked_hits, count_stored, count_out_sector, count_range, count_invalid);
    $display("flushes %0d", flush_count);
    $display("throughput: %0d lanes in %0d full-rate cycles, %0.2f hits per cycle", full_rate_lanes,
             full_rate_cycles, full_rate_cycles ? real'(full_rate_lanes) / full_rate_cycles : 0.0);
    if (errors == 0 && count_stored > 100 && count_out_sector > 10 && count_range > 10)
      $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
