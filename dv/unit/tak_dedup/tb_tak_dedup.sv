// Duplicate track removal unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_dedup;

  localparam W = `TAK_TRACK_W;
  localparam WINDOW = 31;

  typedef logic [W-1:0] word_t;
  typedef struct {
    logic [1:0] kind;
    word_t data;
  } item_t;
  typedef struct {
    word_t word;
    bit last;
    logic [7:0] tag;
    logic [7:0] gen;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_flush_next = 1'b0;
  logic dp_flush = 1'b0;
  logic idle;
  logic [1:0] fd_valid = 2'b00;
  logic [1:0] fd_ready;
  logic [3:0] fd_kind = '0;
  logic [2*W-1:0] fd_data = '0;
  logic [W-1:0] m_track_tdata;
  logic m_track_tvalid;
  logic m_track_tready = 1'b0;
  logic m_track_tlast;
  logic [31:0] sticky = '0;
  logic ee_valid;
  logic [`TAK_TRL_W-1:0] ee_trl;
  logic trk_flush_busy;

  tak_dedup dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next (dp_flush_next),
      .idle          (idle),
      .fd_valid      (fd_valid),
      .fd_ready      (fd_ready),
      .fd_kind       (fd_kind),
      .fd_data       (fd_data),
      .m_track_tdata (m_track_tdata),
      .m_track_tvalid(m_track_tvalid),
      .m_track_tready(m_track_tready),
      .m_track_tlast (m_track_tlast),
      .sticky        (sticky),
      .ee_valid      (ee_valid),
      .ee_trl        (ee_trl),
      .trk_flush_busy(trk_flush_busy)
  );

  // The unit's flush, one cycle after its input
  always @(posedge clk) dp_flush <= rst_n && dp_flush_next;

  // Output port as the shared reset and flush tasks see it
  wire port_valid = m_track_tvalid;
  wire port_last = m_track_tlast;
  wire port_flush_busy = trk_flush_busy;

  always #1 clk = ~clk;

  int seed;
  int num_events;
  int two_pct;
  int one_pct;
  int ready_pct;
  int stall_pct;
  int edge_stall_pct;
  int flushes;
  int max_tracks;
  int share_fixed;
  int chi2_values;
  int hidx_values;
  int stride;
  int min_rate_x1000;
  int resets;

  item_t in_q[$];
  beat_t exp_q[$];
  int errors = 0;
  longint cycle = 0;
  longint budget;
  int tracks_in = 0;
  int tracks_kept = 0;
  int beats_out = 0;
  int ee_seen = 0;
  int flushed_closes = 0;
  longint first_in = -1;
  longint last_in = 0;

  // Shared hits of two tracks, restored coordinates excluded by the bitmap
  function automatic int shared(word_t a, word_t b);
    int n = 0;
    for (int l = 0; l < 8; l++) begin
      if (a[`TAK_TK_BITMAP][l] && b[`TAK_TK_BITMAP][l] &&
          a[`TAK_TK_HIDX_LSB+8*l+:8] == b[`TAK_TK_HIDX_LSB+8*l+:8])
        n++;
    end
    return n;
  endfunction

  // With a stride, tracks share all hits exactly when their positions differ by a
  // multiple of the stride, which puts the only duplicates at the window's edge
  function automatic word_t random_track(int tag, int pos, logic [23:0] chi2_set[4]);
    word_t t;
    for (int i = 0; i < W / 32; i++) t[32*i+:32] = $urandom;
    t[254:243] = '0;
    t[`TAK_TK_TYPE] = 1'b0;
    t[`TAK_TK_TAG] = tag[7:0];
    t[`TAK_TK_CHI2] = chi2_set[$urandom_range(0, chi2_values-1)];
    do t[`TAK_TK_BITMAP] = $urandom; while ($countones(t[`TAK_TK_BITMAP]) < 5);
    for (int l = 0; l < 8; l++) begin
      t[`TAK_TK_HIDX_LSB+8*l+:8] = t[`TAK_TK_BITMAP][l] ? $urandom_range(0, hidx_values - 1) : 0;
    end
    if (stride > 0) begin
      t[`TAK_TK_BITMAP] = 8'hFF;
      for (int l = 0; l < 8; l++) t[`TAK_TK_HIDX_LSB+8*l+:8] = pos % stride;
    end
    return t;
  endfunction

  // Reference duplicate removal and end-event word
  task automatic make_event(int tag);
    int n;
    int share;
    int kept = 0;
    word_t trk[$];
    word_t hdr = '0;
    word_t trl = '0;
    word_t ee = '0;
    logic [7:0] gen = $urandom;
    logic [23:0] chi2_set[4];
    for (int i = 0; i < 4; i++) chi2_set[i] = $urandom_range(0, 3) == 0 ? 24'hFFFFFF : $urandom;
    share = share_fixed >= 0 ? share_fixed : $urandom_range(0, 8);
    case ($urandom_range(
        0, 7
    ))
      0: n = 0;
      1: n = 1;
      2: n = 31 + $urandom_range(0, 2);
      3: n = 63 + $urandom_range(0, 2);
      default: n = $urandom_range(2, max_tracks);
    endcase
    hdr[`TAK_D_TAG] = tag[7:0];
    hdr[`TAK_D_GEN] = gen;
    hdr[`TAK_D_SHARE] = share[3:0];
    hdr[`TAK_D_MON_EN] = $urandom;
    in_q.push_back('{`TAK_K_HDR, hdr});
    for (int i = 0; i < n; i++) begin
      trk.push_back(random_track(tag, i, chi2_set));
      in_q.push_back('{`TAK_K_DATA, trk[i]});
    end
    for (int i = 0; i < n; i++) begin
      bit removed = 0;
      if (share != 0) begin
        for (int j = i - WINDOW; j <= i + WINDOW; j++) begin
          if (j < 0 || j >= n || j == i) continue;
          if (shared(
                  trk[i], trk[j]
              ) >= share && (trk[j][`TAK_TK_CHI2] < trk[i][`TAK_TK_CHI2] ||
                             (trk[j][`TAK_TK_CHI2] == trk[i][`TAK_TK_CHI2] && j < i)))
            removed = 1;
        end
      end
      if (!removed) begin
        exp_q.push_back('{trk[i], 0, tag[7:0], gen});
        kept++;
      end
    end
    tracks_kept += kept;
    trl[`TAK_TRL_W-2:0] = {$urandom, $urandom, $urandom, $urandom, $urandom};
    trl[31:`TAK_EVENT_FLAGS] = '0;
    if ($urandom_range(0, 2) != 0) trl[`TAK_EVENT_FLAGS-1:0] = '0;
    in_q.push_back('{`TAK_K_TRL, trl});
    ee[`TAK_EE_TYPE] = 1'b1;
    ee[`TAK_EE_TAG] = tag[7:0];
    ee[`TAK_EE_GEN] = gen;
    ee[`TAK_EE_FLAGS] = trl[`TAK_T_FLAGS];
    trl[`TAK_T_TRACKS] = kept[15:0];
    ee[`TAK_EE_COUNTS] = trl[`TAK_T_COUNTS];
    exp_q.push_back('{ee, 1, tag[7:0], gen});
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > budget) $fatal(1, "watchdog at cycle %0d, %0d items left", cycle, in_q.size());
  end

  // Sticky register as the register block keeps it, with software clears and
  // load flags arriving at random times
  always @(posedge clk) begin
    logic [31:0] s;
    s = sticky;
    if ($urandom_range(0, 499) == 0) s = s & ~$urandom;
    if ($urandom_range(0, 999) == 0) s[16+$urandom_range(0, 2)] = 1'b1;
    if (ee_valid) s = s | m_track_tdata[`TAK_EE_FLAGS];
    sticky <= rst_n ? s : 32'd0;
  end

  // Port scoreboard
  bit rx_open = 0;
  logic [7:0] rx_tag;
  logic [7:0] rx_gen;
  bit prev_valid = 0;
  bit prev_taken = 0;
  logic [31:0] prev_sticky = '0;
  logic [31:0] load_sticky;
  bit flush_req = 0;
  bit flush_done = 0;
  bit hold_ready = 0;
  int rdy_stall = 0;

  always @(posedge clk) begin
    if (rst_n && m_track_tvalid) begin
      // Sticky seen when this beat was loaded
      if (!prev_valid || prev_taken) load_sticky = prev_sticky;
      if (m_track_tready) begin
        beat_t exp;
        word_t got;
        got = m_track_tdata;
        beats_out++;
        if (exp_q.size() == 0) begin
          $error("unexpected beat at cycle %0d: %h", cycle, got);
          errors++;
        end else begin
          exp = exp_q.pop_front();
          if (exp.last) begin
            exp.word[`TAK_EE_STICKY] = load_sticky | exp.word[`TAK_EE_FLAGS];
          end
          if (got !== exp.word || m_track_tlast !== exp.last) begin
            $error("beat mismatch at cycle %0d\n  got %h last %b\n  exp %h last %b", cycle, got,
                   m_track_tlast, exp.word, exp.last);
            errors++;
          end
          if (ee_valid !== exp.last ||
              (exp.last && ee_trl !== {1'b0, got[`TAK_EE_COUNTS], got[`TAK_EE_FLAGS]})) begin
            $error("ee_valid/ee_trl wrong at cycle %0d", cycle);
            errors++;
          end
          if (exp.last) begin
            ee_seen++;
            rx_open = 0;
            if (got[`TAK_EE_FLAGS] == 32'h1000) flushed_closes++;
          end else begin
            rx_open = 1;
            rx_tag  = exp.tag;
            rx_gen  = exp.gen;
          end
        end
      end
    end else if (rst_n && ee_valid) begin
      $error("ee_valid without a beat");
      errors++;
    end
    prev_valid  = m_track_tvalid;
    prev_taken  = m_track_tvalid && m_track_tready;
    prev_sticky = sticky | (ee_valid ? m_track_tdata[`TAK_EE_FLAGS] : 32'd0);

    // Flush: the held beat stays, and an open frame gets its flushed end-event word
    if (dp_flush) begin
      beat_t held;
      bit open;
      logic [7:0] tag;
      logic [7:0] gen;
      bit have_held;
      have_held = m_track_tvalid && !m_track_tready && exp_q.size() > 0;
      if (have_held) held = exp_q[0];
      open = rx_open;
      tag  = rx_tag;
      gen  = rx_gen;
      if (have_held) begin
        open = !held.last;
        tag  = held.tag;
        gen  = held.gen;
      end
      exp_q.delete();
      in_q.delete();
      if (have_held) exp_q.push_back(held);
      if (open) begin
        word_t ee;
        ee = '0;
        ee[`TAK_EE_TYPE] = 1'b1;
        ee[`TAK_EE_TAG] = tag;
        ee[`TAK_EE_GEN] = gen;
        ee[`TAK_EE_FLAGS] = 32'h1 << `TAK_F_FLUSHED;
        exp_q.push_back('{ee, 1, tag, gen});
      end
    end
  end

  // Flush busy rises in the flush cycle and not before
  bit busy_before = 0;
  always @(posedge clk) begin
    if (rst_n && dp_flush && !trk_flush_busy) begin
      $error("trk_flush_busy low in the flush cycle %0d", cycle);
      errors++;
    end
    if (rst_n && trk_flush_busy && !busy_before && !dp_flush) begin
      $error("trk_flush_busy raised without a flush at cycle %0d", cycle);
      errors++;
    end
    busy_before = trk_flush_busy;
  end

  // Port readiness, with long stalls on end-event words
  always @(posedge clk) begin
    int s;
    s = rdy_stall;
    if (s > 0) s--;
    else if ($urandom_range(0, 999) < stall_pct) s = $urandom_range(20, 300);
    else if (m_track_tvalid && m_track_tlast && m_track_tready && $urandom_range(
            0, 99
        ) < edge_stall_pct)
      s = $urandom_range(50, 400);
    rdy_stall <= s;
    m_track_tready <= !hold_ready && (s == 0) && ($urandom_range(0, 99) < ready_pct);
  end

  // Input driver: 0, 1 or 2 items a cycle, item 0 the older
  bit driving = 0;
  item_t offer[$];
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
      fd_valid <= 2'b00;
      offer.delete();
    end else if (reset_req) begin
      // Port reset in the middle of traffic
      reset_req = 0;
      rst_n <= 1'b0;
      fd_valid <= 2'b00;
      offer.delete();
      reset_left = $urandom_range(2, 6);
    end else if (reset_left > 0) begin
      // The port is quiet in every cycle of the reset, the first one included
      if (m_track_tvalid || (reset_clear && trk_flush_busy)) begin
        $error("m_track_tvalid or flush busy during reset");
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
        while (offer.size() < 2 && in_q.size() > 0) offer.push_back(in_q.pop_front());
        fd_valid <= {offer.size() > 1, offer.size() > 0};
        fd_kind <= {
          offer.size() > 1 ? offer[1].kind : 2'b00, offer.size() > 0 ? offer[0].kind : 2'b00
        };
        fd_data <= {
          offer.size() > 1 ? offer[1].data : word_t'(0),
          offer.size() > 0 ? offer[0].data : word_t'(0)
        };
      end
    end else if (driving) begin
      int take;
      int r;
      take = 0;
      if (fd_valid[0] && fd_ready[0]) take++;
      if (fd_valid[1] && fd_ready[1]) take++;
      if (fd_ready[1] && !fd_ready[0]) begin
        $error("fd_ready[1] without fd_ready[0]");
        errors++;
      end
      for (int i = 0; i < take; i++) begin
        if (offer[0].kind == `TAK_K_DATA) tracks_in++;
        if (first_in < 0) first_in = cycle;
        last_in = cycle;
        void'(offer.pop_front());
      end
      // Refill the offer; an item offered stays offered until taken
      r = $urandom_range(0, 99);
      while (offer.size() < (r < two_pct ? 2 : (r < two_pct + one_pct ? 1 : 0)) && in_q.size() > 0)
      offer.push_back(in_q.pop_front());
      fd_valid <= {offer.size() > 1, offer.size() > 0};
      fd_kind <= {
        offer.size() > 1 ? offer[1].kind : 2'b00, offer.size() > 0 ? offer[0].kind : 2'b00
      };
      fd_data <= {
        offer.size() > 1 ? offer[1].data : word_t'(0), offer.size() > 0 ? offer[0].data : word_t'(0)
      };
    end
  end

  `include "tak_reset_flush.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", num_events)) num_events = 200;
    if (!$value$plusargs("two=%d", two_pct)) two_pct = 60;
    if (!$value$plusargs("one=%d", one_pct)) one_pct = 25;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 2;
    if (!$value$plusargs("edge_stall=%d", edge_stall_pct)) edge_stall_pct = 10;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    if (!$value$plusargs("max_tracks=%d", max_tracks)) max_tracks = 120;
    if (!$value$plusargs("share=%d", share_fixed)) share_fixed = -1;
    if (!$value$plusargs("chi2_values=%d", chi2_values)) chi2_values = 4;
    if (!$value$plusargs("hidx_values=%d", hidx_values)) hidx_values = 3;
    if (!$value$plusargs("stride=%d", stride)) stride = 0;
    if (!$value$plusargs("min_rate=%d", min_rate_x1000)) min_rate_x1000 = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    void'($urandom(seed));
    budget = 20000 + num_events * (max_tracks * 20 + 400);

    repeat (5) begin
      @(posedge clk);
      if (m_track_tvalid) begin
        $error("m_track_tvalid high during the power-up reset");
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

    while ((exp_q.size() > 0 || in_q.size() > 0 || offer.size() > 0) && errors == 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle || trk_flush_busy) begin
      $error("not idle at the end");
      errors++;
    end

    $display("tracks in %0d, kept %0d, beats out %0d, end-event words %0d, flushed closes %0d",
             tracks_in, tracks_kept, beats_out, ee_seen, flushed_closes);
    if (last_in > first_in) begin
      real rate;
      rate = real'(tracks_in) / real'(last_in - first_in + 1);
      $display("throughput: %0.3f tracks per cycle into dedup (%0d cycles)", rate,
               last_in - first_in + 1);
      if (rate * 1000.0 < real'(min_rate_x1000)) begin
        $error("throughput below %0d/1000 tracks per cycle", min_rate_x1000);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
