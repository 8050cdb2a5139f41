// Monitor formatter unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_mon;

  localparam ITEM_W = `TAK_KIND_W + `TAK_ROAD_ITEM_W;
  typedef logic [ITEM_W-1:0] item_t;
  typedef logic [32:0] beat_t;  // {tlast, tdata}

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush = 1'b0;
  logic idle;
  logic rm_valid = 1'b0;
  logic rm_ready;
  logic [`TAK_KIND_W-1:0] rm_kind = '0;
  logic [`TAK_ROAD_ITEM_W-1:0] rm_data = '0;
  logic [31:0] m_mon_tdata;
  logic m_mon_tvalid;
  logic m_mon_tready = 1'b0;
  logic m_mon_tlast;
  logic mon_flush_busy;

  tak_mon dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush      (dp_flush),
      .idle          (idle),
      .rm_valid      (rm_valid),
      .rm_ready      (rm_ready),
      .rm_kind       (rm_kind),
      .rm_data       (rm_data),
      .m_mon_tdata   (m_mon_tdata),
      .m_mon_tvalid  (m_mon_tvalid),
      .m_mon_tready  (m_mon_tready),
      .m_mon_tlast   (m_mon_tlast),
      .mon_flush_busy(mon_flush_busy)
  );

  // Output port as the shared reset and flush tasks see it
  wire port_valid = m_mon_tvalid;
  wire port_last = m_mon_tlast;
  wire port_flush_busy = mon_flush_busy;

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
  int resets;

  item_t in_q[$];
  beat_t exp_q[$];
  int errors = 0;
  longint cycle = 0;
  longint budget;
  int words_out = 0;
  int roads_in = 0;
  int flushed_closes = 0;
  int held_at_flush = 0;
  longint first_out = -1;
  longint last_out = 0;

  function automatic beat_t road_word(logic [11:0] road, bit dropped, logic [7:0] tag);
    beat_t b = '0;
    b[11:0] = road;
    b[12] = dropped;
    b[20:13] = tag;
    return b;
  endfunction

  function automatic beat_t end_word(logic [7:0] tag, int roads, bit flushed, bit error);
    beat_t b = '0;
    b[32] = 1'b1;
    b[31:30] = 2'd2;
    b[7:0] = tag;
    b[20:8] = roads[12:0];
    b[21] = flushed;
    b[22] = error;
    return b;
  endfunction

  // Reference formatter, written from the monitor stream format
  task automatic make_event(int tag);
    int n;
    bit mon_en = ($urandom_range(0, 99) < mon_pct);
    bit bitmap_en = ($urandom_range(0, 99) < bitmap_pct);
    logic [`TAK_ROAD_ITEM_W-1:0] hdr = '0;
    logic [`TAK_ROAD_ITEM_W-1:0] trl = '0;
    case ($urandom_range(
        0, 5
    ))
      0: n = 0;
      1: n = 1;
      default: n = $urandom_range(2, max_roads);
    endcase
    hdr[63:0] = {$urandom, $urandom};
    hdr[`TAK_D_TAG] = tag[7:0];
    hdr[`TAK_D_MON_EN] = mon_en;
    hdr[`TAK_D_BITMAP_EN] = bitmap_en;
    in_q.push_back({`TAK_K_HDR, hdr});
    for (int i = 0; i < n; i++) begin
      logic [`TAK_ROAD_ITEM_W-1:0] d = '0;
      d[`TAK_RI_ROAD] = $urandom;
      d[`TAK_RI_BITMAP] = $urandom;
      d[`TAK_RI_DROPPED] = $urandom;
      in_q.push_back({`TAK_K_DATA, d});
      roads_in++;
      if (mon_en) begin
        exp_q.push_back(road_word(d[`TAK_RI_ROAD], d[`TAK_RI_DROPPED], tag[7:0]));
        if (bitmap_en) exp_q.push_back({1'b0, 2'd1, 22'd0, d[`TAK_RI_BITMAP]});
      end
    end
    trl[`TAK_TRL_W-1:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    trl[31:`TAK_EVENT_FLAGS] = '0;
    if ($urandom_range(0, 1)) trl[`TAK_EVENT_FLAGS-1:0] = '0;
    in_q.push_back({`TAK_K_TRL, trl});
    if (mon_en) exp_q.push_back(end_word(tag[7:0], mon_en ? n : 0, 0, |trl[`TAK_EVENT_FLAGS-1:0]));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // Port view of the open frame
  bit rx_open = 0;
  int rx_roads = 0;
  logic [7:0] rx_tag;

  // Scoreboard; at a flush the expected stream becomes the held beat and the
  // closing word of the frame seen on the port
  bit flush_req = 0;
  bit flush_done = 0;
  bit hold_ready = 0;
  int rdy_stall = 0;
  always @(posedge clk) begin
    if (rst_n && m_mon_tvalid && m_mon_tready) begin
      beat_t got, exp;
      got = {m_mon_tlast, m_mon_tdata};
      words_out++;
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      if (exp_q.size() == 0) begin
        $error("unexpected beat %h at cycle %0d", got, cycle);
        errors++;
      end else begin
        exp = exp_q.pop_front();
        if (got !== exp) begin
          $error("mismatch at cycle %0d: got %h exp %h", cycle, got, exp);
          errors++;
        end
      end
      if (m_mon_tlast) begin
        rx_open  = 0;
        rx_roads = 0;
        if (m_mon_tdata[21]) flushed_closes++;
      end else begin
        rx_open = 1;
        if (m_mon_tdata[31:30] == 2'd0) begin
          rx_roads++;
          rx_tag = m_mon_tdata[20:13];
        end
      end
    end
    if (dp_flush) begin
      bit open;
      int roads;
      open  = rx_open;
      roads = rx_roads;
      exp_q.delete();
      in_q.delete();
      if (m_mon_tvalid && !m_mon_tready) begin
        held_at_flush++;
        exp_q.push_back({m_mon_tlast, m_mon_tdata});
        if (!m_mon_tlast) begin
          open = 1;
          if (m_mon_tdata[31:30] == 2'd0) begin
            roads++;
            rx_tag = m_mon_tdata[20:13];
          end
        end else begin
          open = 0;
        end
      end
      if (open) exp_q.push_back(end_word(rx_tag, roads, 1, 0));
    end
  end

  // Port readiness
  always @(posedge clk) begin
    if (rdy_stall > 0) rdy_stall <= rdy_stall - 1;
    else if ($urandom_range(0, 999) < stall_pct) rdy_stall <= $urandom_range(20, 300);
    m_mon_tready <= !hold_ready && (rdy_stall == 0) && ($urandom_range(0, 99) < ready_pct);
  end

  // Input driver, also driving flushes and port resets in mid-traffic
  bit driving = 0;
  bit reset_req = 0;
  bit reset_clear = 0;
  int reset_left = 0;
  always @(posedge clk) begin
    if (dp_flush) begin
      dp_flush <= 1'b0;
      flush_done = 1;
    end else if (flush_req) begin
      flush_req = 0;
      dp_flush <= 1'b1;
      rm_valid <= 1'b0;
    end else if (reset_req) begin
      reset_req = 0;
      rst_n <= 1'b0;
      rm_valid <= 1'b0;
      reset_left = $urandom_range(2, 6);
    end else if (reset_left > 0) begin
      // The port is quiet in every cycle of the reset, the first one included
      if (m_mon_tvalid || (reset_clear && mon_flush_busy)) begin
        $error("m_mon_tvalid or flush busy during reset");
        errors++;
      end
      if (!reset_clear) begin
        in_q.delete();
        exp_q.delete();
        rx_open = 0;
        rx_roads = 0;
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
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($urandom(seed));
    budget = 10000 + num_events * (max_roads * 12 + 100);

    repeat (5) begin
      @(posedge clk);
      if (m_mon_tvalid) begin
        $error("m_mon_tvalid high during the power-up reset");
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
    if (!idle || mon_flush_busy) begin
      $error("not idle at the end");
      errors++;
    end
    if (exp_q.size() != 0) begin
      $error("%0d words never sent", exp_q.size());
      errors++;
    end

    $display("roads in %0d, words out %0d, flushed closes %0d, held at flush %0d", roads_in,
             words_out, flushed_closes, held_at_flush);
    if (last_out > first_out)
      $display(
          "throughput: %0.3f words per cycle on m_mon",
          real'(words_out) / real'(last_out - first_out + 1)
      );
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
