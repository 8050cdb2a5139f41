// Monitor formatter unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_mon;

  localparam ITEM_W = `TAK_KIND_W + `TAK_ROAD_ITEM_W;
  typedef logic [ITEM_W-1:0] item_t;
  typedef logic [32:0] beat_t;  // {local_up, local_data}

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;
  logic idle;
  logic rm_valid = 1'b0;
  logic rm_ready;
  logic [`TAK_KIND_W-1:0] rm_kind = '0;
  logic [`TAK_ROAD_ITEM_W-1:0] rm_data = '0;
  logic local_valid;
  logic local_ready = 1'b0;
  logic [31:0] local_data;
  logic local_up;

  tak_mon dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle       (idle),
      .rm_valid   (rm_valid),
      .rm_ready   (rm_ready),
      .rm_kind    (rm_kind),
      .rm_data    (rm_data),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_data (local_data),
      .local_up   (local_up)
  );

  // The formatter registers the flush from its next value, and the checks use this copy
  logic dp_flush = 1'b0;
  always @(posedge clk) dp_flush <= rst_n && dp_flush_next;

  // Output as the shared reset and flush tasks see it. The formatter drops its word at a flush,
  // so nothing is held once the flush cycle has passed.
  wire port_valid = local_valid;
  wire port_last = (local_data[31:30] == 2'd2);
  wire port_flush_busy = dp_flush;

  always #1 clk = ~clk;

  int seed;
  int num_events;
  int valid_pct;
  int ready_pct;
  int stall_pct;
  int mon_pct;
  int bitmap_pct;
  int flushes;
  int max_roads;
  int min_roads;
  int resets;
  int up_pct;
  int down_pct;
  int need_saturated;

  item_t in_q[$];
  beat_t exp_q[$];
  int errors = 0;
  longint cycle = 0;
  longint budget;
  int words_out = 0;
  int roads_in = 0;
  int end_words = 0;
  int silent_ends = 0;
  int saturated = 0;
  int held_at_flush = 0;
  longint first_out = -1;
  longint last_out = 0;

  // Expected words, parity in bit 29 and the upstream bit on top
  function automatic beat_t with_parity(bit up, logic [31:0] w);
    w[29] = ^w;
    return {up, w};
  endfunction

  function automatic beat_t road_word(bit up, logic [11:0] road, bit dropped, logic [7:0] tag,
                                      logic [3:0] chip, bit follows);
    logic [31:0] w = '0;
    w[11:0] = road;
    w[12] = dropped;
    w[20:13] = tag;
    w[24:21] = chip;
    w[25] = follows;
    return with_parity(up, w);
  endfunction

  function automatic beat_t bitmap_word(bit up, logic [7:0] bitmap, logic [7:0] tag);
    logic [31:0] w = '0;
    w[31:30] = 2'd1;
    w[7:0]   = bitmap;
    w[20:13] = tag;
    return with_parity(up, w);
  endfunction

  function automatic beat_t end_word(bit up, logic [7:0] tag, int roads, bit error);
    logic [31:0] w = '0;
    w[31:30] = 2'd2;
    w[7:0] = tag;
    w[20:8] = (roads > 'h1FFF) ? 13'h1FFF : roads[12:0];
    w[22] = error;
    return with_parity(up, w);
  endfunction

  // Reference formatter, written from the monitor stream format
  task automatic make_event(int tag);
    int n;
    bit mon_en = ($urandom_range(0, 99) < mon_pct);
    bit bitmap_en = ($urandom_range(0, 99) < bitmap_pct);
    bit up = ($urandom_range(0, 99) < up_pct);
    bit down = ($urandom_range(0, 99) < down_pct);
    logic [3:0] chip = $urandom;
    logic [`TAK_ROAD_ITEM_W-1:0] hdr = '0;
    logic [`TAK_ROAD_ITEM_W-1:0] trl = '0;
    case ($urandom_range(
        0, 5
    ))
      0: n = min_roads;
      1: n = (min_roads > 1) ? min_roads : 1;
      default: n = $urandom_range(min_roads > 2 ? min_roads : 2, max_roads);
    endcase
    hdr[`TAK_DESC_W-1:0] = {$urandom, $urandom, $urandom};
    hdr[`TAK_D_TAG] = tag[7:0];
    hdr[`TAK_D_MON_EN] = mon_en;
    hdr[`TAK_D_BITMAP_EN] = bitmap_en;
    hdr[`TAK_D_CHAIN_ID] = chip;
    hdr[`TAK_D_CHAIN_UP] = up;
    hdr[`TAK_D_CHAIN_DOWN] = down;
    in_q.push_back({`TAK_K_HDR, hdr});
    for (int i = 0; i < n; i++) begin
      logic [`TAK_ROAD_ITEM_W-1:0] d = '0;
      d[`TAK_RI_ROAD] = $urandom;
      d[`TAK_RI_BITMAP] = $urandom;
      d[`TAK_RI_DROPPED] = $urandom;
      in_q.push_back({`TAK_K_DATA, d});
      roads_in++;
      if (mon_en) begin
        exp_q.push_back(road_word(up, d[`TAK_RI_ROAD], d[`TAK_RI_DROPPED], tag[7:0], chip, bitmap_en
                        ));
        if (bitmap_en) exp_q.push_back(bitmap_word(up, d[`TAK_RI_BITMAP], tag[7:0]));
      end
    end
    trl[`TAK_TRL_W-1:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    trl[31:`TAK_EVENT_FLAGS] = '0;
    if ($urandom_range(0, 1)) trl[`TAK_EVENT_FLAGS-1:0] = '0;
    in_q.push_back({`TAK_K_TRL, trl});
    if (mon_en || up || down) begin
      exp_q.push_back(end_word(up, tag[7:0], mon_en ? n : 0, |trl[`TAK_EVENT_FLAGS-1:0]));
      if (!mon_en) silent_ends++;
      if (mon_en && n > 'h1FFF) saturated++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // View of the open frame, for the shared flush task
  bit rx_open = 0;

  // Scoreboard. A flush drops the held word and the rest of the event, so the expected stream
  // is emptied and the next event starts afresh.
  bit flush_req = 0;
  bit flush_done = 0;
  bit hold_ready = 0;
  int rdy_stall = 0;
  always @(posedge clk) begin
    if (rst_n && local_valid && local_ready) begin
      beat_t got, exp;
      got = {local_up, local_data};
      words_out++;
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      if (exp_q.size() == 0) begin
        $error("unexpected word %h at cycle %0d", got, cycle);
        errors++;
      end else begin
        exp = exp_q.pop_front();
        if (got !== exp) begin
          $error("mismatch at cycle %0d: got %h exp %h", cycle, got, exp);
          errors++;
        end
      end
      if (local_data[31:30] == 2'd2) begin
        rx_open = 0;
        end_words++;
      end else begin
        rx_open = 1;
      end
    end
    if (dp_flush) begin
      if (local_valid && !local_ready) held_at_flush++;
      exp_q.delete();
      in_q.delete();
      rx_open = 0;
    end
  end

  // Merge readiness
  always @(posedge clk) begin
    if (rdy_stall > 0) rdy_stall <= rdy_stall - 1;
    else if ($urandom_range(0, 999) < stall_pct) rdy_stall <= $urandom_range(20, 300);
    local_ready <= !hold_ready && (rdy_stall == 0) && ($urandom_range(0, 99) < ready_pct);
  end

  // Input driver, also driving flushes and port resets in mid-traffic
  bit driving = 0;
  bit reset_req = 0;
  bit reset_clear = 0;
  int reset_left = 0;
  always @(posedge clk) begin
    if (dp_flush_next) begin
      dp_flush_next <= 1'b0;
    end else if (dp_flush) begin
      flush_done = 1;
    end else if (flush_req) begin
      flush_req = 0;
      dp_flush_next <= 1'b1;
      rm_valid <= 1'b0;
    end else if (reset_req) begin
      reset_req = 0;
      rst_n <= 1'b0;
      rm_valid <= 1'b0;
      reset_left = $urandom_range(2, 6);
    end else if (reset_left > 0) begin
      // Nothing is offered from the second cycle of the reset on
      if (reset_clear && local_valid) begin
        $error("local_valid during reset");
        errors++;
      end
      if (!reset_clear) begin
        in_q.delete();
        exp_q.delete();
        rx_open = 0;
        reset_clear = 1;
      end
      reset_left--;
      if (reset_left == 0) begin
        // The next event starts in the first cycle after the reset
        rst_n <= 1'b1;
        if (in_q.size() > 0) begin
          item_t it;
          it = in_q.pop_front();
          rm_valid <= 1'b1;
          rm_kind  <= it[ITEM_W-1-:2];
          rm_data  <= it[`TAK_ROAD_ITEM_W-1:0];
        end
      end
    end else if (driving) begin
      if (!rm_valid || rm_ready) begin
        if (in_q.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          item_t it;
          it = in_q.pop_front();
          rm_valid <= 1'b1;
          rm_kind  <= it[ITEM_W-1-:2];
          rm_data  <= it[`TAK_ROAD_ITEM_W-1:0];
        end else begin
          rm_valid <= 1'b0;
        end
      end
    end
  end

  `include "tak_reset_flush.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", num_events)) num_events = 300;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 85;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 3;
    if (!$value$plusargs("mon=%d", mon_pct)) mon_pct = 75;
    if (!$value$plusargs("bitmap=%d", bitmap_pct)) bitmap_pct = 50;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    if (!$value$plusargs("max_roads=%d", max_roads)) max_roads = 80;
    if (!$value$plusargs("min_roads=%d", min_roads)) min_roads = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("up=%d", up_pct)) up_pct = 30;
    if (!$value$plusargs("down=%d", down_pct)) down_pct = 30;
    if (!$value$plusargs("need_saturated=%d", need_saturated)) need_saturated = 0;
    void'($urandom(seed));
    budget = 10000 + num_events * (max_roads * 12 + 100);

    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (local_valid) begin
        $error("local_valid high during the power-up reset");
        errors++;
      end
    end
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    driving = 1;

    for (int e = 0; e < num_events; e++) begin
      while (in_q.size() > 300) @(posedge clk);
      make_event(e);
      reset_and_flush(e);
    end

    while ((exp_q.size() > 0 || in_q.size() > 0) && errors == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle) begin
      $error("not idle at the end");
      errors++;
    end
    if (exp_q.size() != 0) begin
      $error("%0d words never sent", exp_q.size());
      errors++;
    end
    if (saturated < need_saturated) begin
      $error("%0d events above 0x1FFF road words, %0d needed", saturated, need_saturated);
      errors++;
    end

    $display(
        "roads in %0d, words out %0d, end words %0d, events made with only an end word %0d, %0d saturated, held at flush %0d",
        roads_in, words_out, end_words, silent_ends, saturated, held_at_flush);
    if (last_out > first_out)
      $display(
          "throughput: %0.3f words per cycle on the local stream",
          real'(words_out) / real'(last_out - first_out + 1)
      );
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
