// Spy buffer unit testbench
`timescale 1ns / 1ps
`include "tak_defs.vh"

module tb_tak_spy;

  localparam DEPTH = 256;
  localparam TAPS = 11;
  localparam TAP_MON = 8;
  localparam TAP_TRK = 9;
  localparam TAP_CHAIN = 10;
  localparam EVENTS = 16;
  // Cycles after a freeze, release, reset or the last word before the status must hold
  localparam SETTLE = 8;
  localparam MAX_LATENCY = 6;

  // Model entry {tlast, tag, tdata}
  typedef logic [8+1+255:0] entry_t;
  typedef struct packed {
    logic [7:0]  tag;
    logic        named;
    logic [63:0] start;
  } event_t;
  typedef struct packed {
    logic        frozen;
    logic [7:0]  fail_tag;
    logic        wrapped;
    logic [15:0] next_pos;
    logic        overwritten;
    logic        missing;
    logic [15:0] fail_pos;
  } status_t;
  typedef struct packed {
    logic [31:0] data;
    logic [63:0] issued;
    logic [3:0]  tap;
    logic [15:0] pos;
    logic [3:0]  word;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`TAK_LAYERS-1:0] hit_valid = '0;
  logic [`TAK_LAYERS*32-1:0] hit_data = '0;
  logic [`TAK_LAYERS*8-1:0] hit_tag = '0;
  logic [`TAK_LAYERS-1:0] hit_last = '0;
  logic [`TAK_LAYERS*8-1:0] hit_event = '0;
  logic [`TAK_LAYERS-1:0] hit_first = '0;
  logic mon_valid = 1'b0;
  logic [31:0] mon_data = '0;
  logic mon_last = 1'b0;
  logic trk_valid = 1'b0;
  logic [`TAK_TRACK_W-1:0] trk_data = '0;
  logic trk_last = 1'b0;
  logic chain_valid = 1'b0;
  logic [31:0] chain_data = '0;
  logic chain_last = 1'b0;
  logic [31:0] freeze_mask = '0;
  logic [3:0] tap_sel = '0;
  logic spy_release = 1'b0;
  logic rd_req = 1'b0;
  logic [15:0] rd_pos = '0;
  logic [3:0] rd_word = '0;
  logic rd_valid;
  logic [31:0] rd_data;
  logic frozen;
  logic [7:0] fail_tag;
  logic sel_wrapped;
  logic [15:0] sel_next_pos;
  logic sel_overwritten;
  logic sel_missing;
  logic [15:0] sel_fail_pos;

  tak_spy #(
      .DEPTH(DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .hit_valid      (hit_valid),
      .hit_data       (hit_data),
      .hit_tag        (hit_tag),
      .hit_last       (hit_last),
      .hit_event      (hit_event),
      .hit_first      (hit_first),
      .mon_valid      (mon_valid),
      .mon_data       (mon_data),
      .mon_last       (mon_last),
      .trk_valid      (trk_valid),
      .trk_data       (trk_data),
      .trk_last       (trk_last),
      .chain_valid    (chain_valid),
      .chain_data     (chain_data),
      .chain_last     (chain_last),
      .freeze_mask    (freeze_mask),
      .tap_sel        (tap_sel),
      .spy_release    (spy_release),
      .rd_req         (rd_req),
      .rd_pos         (rd_pos),
      .rd_word        (rd_word),
      .rd_valid       (rd_valid),
      .rd_data        (rd_data),
      .frozen         (frozen),
      .fail_tag       (fail_tag),
      .sel_wrapped    (sel_wrapped),
      .sel_next_pos   (sel_next_pos),
      .sel_overwritten(sel_overwritten),
      .sel_missing    (sel_missing),
      .sel_fail_pos   (sel_fail_pos)
  );

  always #1 clk = ~clk;

  // Knobs
  int seed;
  longint max_cycles;
  int valid_pct;
  int flag_pct;
  int long_permille;
  int edge_permille;
  int mon_off_pct;
  int closed_pct;
  int window;
  int reset_permille;
  int release_permille;
  int race_permille;
  int both_permille;
  int mask_upper_pct;
  int min_freezes;
  int need_overwritten;
  int need_missing;
  int need_race;
  int need_outside;
  int need_reset;
  int need_mon_freezes;
  int need_both;

  int errors = 0;
  longint cycle = 0;

  // Reference record, kept from the words driven at the ports. A layer word belongs to the
  // event the ingress had open at the pop, known here by its serial number, or when none was
  // open to the event named by the word's own tag, which is the event of the word before if
  // that one has the same name. A layer tap starts an event where the event changes, m_mon,
  // m_track and s_chain after a tlast.
  entry_t ring[TAPS][DEPTH];
  longint total[TAPS];
  bit starting[TAPS];
  longint prev_key[TAPS];
  logic [7:0] prev_name[TAPS];
  bit prev_last[TAPS];
  event_t kept[TAPS][$];
  bit m_frozen = 0;
  logic [7:0] m_fail_tag = '0;
  longint change_cycle = 0;
  // State before the last release, which a read in the next cycle still sees
  longint snap_total[TAPS];
  bit snap_frozen = 0;
  longint release_edge = -10;
  longint word_cycle = 0;
  longint sel_cycle = 0;
  logic [3:0] last_sel = '0;

  // Coverage of the run
  int cnt_freezes = 0;
  int cnt_mon_freezes = 0;
  int cnt_both = 0;
  int cnt_faults_outside = 0;
  int cnt_chain_odd = 0;
  int cnt_races = 0;
  int cnt_outside = 0;
  int cnt_upper_only = 0;
  int cnt_resets = 0;
  int cnt_releases = 0;
  int cnt_status_checks = 0;
  int cnt_overwritten = 0;
  int cnt_missing = 0;
  int cnt_begin_inside = 0;
  int cnt_go_on_after_last = 0;
  int cnt_found = 0;
  int cnt_wrapped = 0;
  int cnt_reads = 0;
  int cnt_read_data = 0;
  int cnt_long = 0;
  int cnt_full_cycles = 0;
  int latency = -1;
  int cnt_read_after = 0;

  function automatic void model_clear();
    for (int t = 0; t < TAPS; t++) begin
      total[t] = 0;
      starting[t] = 1;
      kept[t].delete();
    end
    m_frozen   = 0;
    m_fail_tag = '0;
  endfunction

  // key is the serial number of the open event of a layer word, or -1 when none was open
  function automatic void model_record(int t, entry_t e, logic [7:0] tag, bit named, longint key);
    bit begins;
    if (t >= `TAK_LAYERS) begins = starting[t] || prev_last[t];
    else if (key >= 0) begins = starting[t] || key != prev_key[t];
    else begins = starting[t] || tag != prev_name[t];
    if (t < `TAK_LAYERS && !starting[t]) begin
      if (begins && !prev_last[t]) cnt_begin_inside++;
      if (!begins && prev_last[t]) cnt_go_on_after_last++;
    end
    if (begins) begin
      event_t ev;
      ev.tag   = tag;
      ev.named = named;
      ev.start = total[t];
      kept[t].push_back(ev);
      if (kept[t].size() > EVENTS) void'(kept[t].pop_front());
    end
    ring[t][total[t]%DEPTH] = e;
    total[t]++;
    if (key >= 0) prev_key[t] = key;
    else if (begins) prev_key[t] = -2 - longint'(tag);
    prev_name[t] = tag;
    starting[t]  = 0;
    prev_last[t] = e[264];
  endfunction

  function automatic logic [31:0] predict_read(int tap, int pos, int word);
    entry_t e;
    bit held = m_frozen;
    longint written = (tap < TAPS) ? total[tap] : 0;
    if (cycle == release_edge + 1) begin
      held = snap_frozen;
      written = (tap < TAPS) ? snap_total[tap] : 0;
    end
    if (!held || tap >= TAPS || pos >= DEPTH) return '0;
    if (written < DEPTH && pos >= written) return '0;
    e = ring[tap][pos];
    if (tap < `TAK_LAYERS) begin
      if (word == 0) return e[31:0];
      if (word == 1) return {23'd0, e[264], e[263:256]};
    end else if (tap == TAP_MON || tap == TAP_CHAIN) begin
      if (word == 0) return e[31:0];
      if (word == 1) return {23'd0, e[264], 8'd0};
    end else begin
      if (word < 8) return e[32*word+:32];
      if (word == 8) return {23'd0, e[264], 8'd0};
    end
    return '0;
  endfunction

  function automatic status_t predict_status(int sel);
    status_t s = '0;
    s.frozen   = m_frozen;
    s.fail_tag = m_frozen ? m_fail_tag : 8'd0;
    if (sel < TAPS) begin
      s.wrapped  = (total[sel] >= DEPTH);
      s.next_pos = 16'(total[sel] % DEPTH);
      if (m_frozen) begin
        int hit = -1;
        for (int i = kept[sel].size() - 1; i >= 0; i--) begin
          if (kept[sel][i].named && kept[sel][i].tag == m_fail_tag) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          s.missing = 1;
        end else begin
          s.fail_pos = 16'(kept[sel][hit].start % DEPTH);
          s.overwritten = (total[sel] - longint'(kept[sel][hit].start)) > DEPTH;
        end
      end
    end
    return s;
  endfunction

  function automatic bit flagged_end(logic [255:0] data, logic last, logic [31:0] mask);
    logic [31:0] flags = data[`TAK_EE_FLAGS];
    return last && data[`TAK_EE_TYPE] && ((flags[12:0] & mask[12:0]) != '0);
  endfunction

  // A merged end-event word on m_mon freezes with chain fault bit 24 + c against mask bit 20 + c
  function automatic bit flagged_mon(logic [31:0] data, logic last, logic [31:0] mask);
    return last && data[31:30] == 2'd2 && ((data[28:24] & mask[24:20]) != '0);
  endfunction

  // Monitor and s_chain words are named by the end-event tag or by bits [20:13]
  function automatic logic [7:0] word_name(logic [31:0] data);
    return (data[31:30] == 2'd2) ? data[7:0] : data[20:13];
  endfunction

  // Traffic sources. Every tap plays the same event sequence at its own pace, within a
  // window of events of the slowest tap, and m_mon skips the events with the monitor off.
  // s_chain words come as received, with any parity and now and then a kind or tlast that a
  // good upstream would not send.
  int next_event[TAPS];
  int cur_event[TAPS];
  int remaining[TAPS];
  int word_idx[TAPS];
  bit mon_bitmap = 0;
  logic [7:0] ev_tag[int];
  longint ev_serial[int];
  longint serial = 0;
  bit ev_mon[int];
  // Per layer: whether the ingress has the current event open, and the key of the last pop
  bit layer_open[`TAK_LAYERS];
  longint pop_key[`TAK_LAYERS];
  longint hit_key[`TAK_LAYERS];
  int events_made = 0;
  logic [7:0] tag_base;

  bit traffic_on = 0;
  bit release_req = 0;
  bit race_req = 0;
  bit both_req = 0;
  int reset_left = 0;

  function automatic void make_events(int upto);
    while (events_made <= upto) begin
      int r = $urandom_range(0, 99);
      if (events_made == 0) ev_tag[0] = tag_base;
      else if (r < 3) ev_tag[events_made] = ev_tag[events_made-1];
      else if (r < 5) ev_tag[events_made] = 8'($urandom);
      else ev_tag[events_made] = ev_tag[events_made-1] + 8'd1;
      ev_mon[events_made] = ($urandom_range(0, 99) >= mon_off_pct);
      ev_serial[events_made] = 256 + serial;
      serial++;
      events_made++;
    end
  endfunction

  function automatic int pick_length();
    int r = $urandom_range(0, 999);
    if (r < edge_permille) return $urandom_range(DEPTH - 2, DEPTH + 2);
    r = $urandom_range(0, 999);
    if (r < long_permille) return $urandom_range(257, 420);
    if (r < long_permille + 250) return $urandom_range(13, 80);
    return $urandom_range(1, 12);
  endfunction

  function automatic void restart_sources();
    for (int t = 0; t < TAPS; t++) begin
      next_event[t] = 0;
      remaining[t]  = 0;
    end
    ev_tag.delete();
    ev_mon.delete();
    events_made = 0;
    tag_base = 8'($urandom);
  endfunction

  function automatic int slowest();
    int m = next_event[0];
    for (int t = 1; t < TAPS; t++) if (next_event[t] < m) m = next_event[t];
    return m;
  endfunction

  // Starts the tap's next event if the window allows
  function automatic bit open_event(int t, bit force_open);
    int k = next_event[t];
    int limit = slowest() + window;
    make_events(k + 1000);
    if (t == TAP_MON) while (!ev_mon[k] && k <= limit) k++;
    if (k > limit && !force_open) begin
      next_event[t] = k;
      return 0;
    end
    cur_event[t]  = k;
    next_event[t] = k + 1;
    remaining[t]  = pick_length();
    word_idx[t]   = 0;
    if (remaining[t] > DEPTH) cnt_long++;
    if (t == TAP_MON) mon_bitmap = $urandom_range(0, 1);
    if (t < `TAK_LAYERS) layer_open[t] = ($urandom_range(0, 99) >= closed_pct);
    return 1;
  endfunction

  function automatic logic [31:0] pick_flags(bit force_flag);
    logic [31:0] flags = '0;
    if ($urandom_range(0, 99) < flag_pct) flags[12:0] = 13'(1 << $urandom_range(0, 12));
    if ($urandom_range(0, 3) == 0) flags[12:0] = flags[12:0] | 13'($urandom);
    if ($urandom_range(0, 1) == 0) flags[31:13] = 19'($urandom);
    if (force_flag) begin
      logic [12:0] bits = freeze_mask[12:0];
      // lowest set bit of the mask
      flags[12:0] = flags[12:0] | (bits & (~bits + 13'd1));
    end
    return flags;
  endfunction

  function automatic logic [4:0] pick_faults(bit force_flag);
    logic [4:0] faults = '0;
    if ($urandom_range(0, 99) < flag_pct) faults = 5'(1 << $urandom_range(0, 4));
    if ($urandom_range(0, 7) == 0) faults = faults | 5'($urandom);
    if (force_flag) begin
      logic [4:0] bits = freeze_mask[24:20];
      faults = faults | (bits & (~bits + 5'd1));
    end
    return faults;
  endfunction

  // Random word of tap t for its current event
  task automatic emit(int t, bit force_flag);
    logic [7:0] tag = ev_tag[cur_event[t]];
    bit first = (word_idx[t] == 0);
    bit last = (remaining[t] == 1);
    logic [7:0] word_tag = (first || $urandom_range(0, 3) != 0) ? tag : 8'($urandom);
    if (t < `TAK_LAYERS) begin
      // A tlast inside a layer event, as from a late word, must not end it. Words of an event
      // that is not open carry another tag more rarely, since each of those begins an event.
      longint key = layer_open[t] ? ev_serial[cur_event[t]] : -1;
      if (!layer_open[t] && $urandom_range(0, 3) != 0) word_tag = tag;
      hit_valid[t] <= 1'b1;
      hit_data[t*32+:32] <= $urandom;
      hit_tag[t*8+:8] <= word_tag;
      hit_last[t] <= last || $urandom_range(0, 19) == 0;
      hit_event[t*8+:8] <= layer_open[t] ? tag : word_tag;
      hit_first[t] <= layer_open[t] && (key != pop_key[t]);
      hit_key[t] <= key;
      pop_key[t] = key;
    end else if (t == TAP_MON) begin
      logic [31:0] w = $urandom;
      if (last) begin
        w[31:23] = '0;
        w[`TAK_MON_TYPE] = `TAK_MON_T_END;
        w[`TAK_ME_TAG] = word_tag;
        w[`TAK_ME_FAULTS] = pick_faults(force_flag);
      end else if (mon_bitmap && word_idx[t][0]) begin
        w[31:8] = '0;
        w[`TAK_MON_TYPE] = `TAK_MON_T_BITMAP;
        w[`TAK_MB_TAG] = word_tag;
      end else begin
        w[31:21] = '0;
        w[`TAK_MON_TYPE] = `TAK_MON_T_ROAD;
        w[`TAK_MR_TAG] = word_tag;
      end
      mon_valid <= 1'b1;
      mon_data  <= w;
      mon_last  <= last;
    end else if (t == TAP_CHAIN) begin
      logic [31:0] w = $urandom;
      logic odd = ($urandom_range(0, 15) == 0);
      if (odd) w[31:30] = 2'($urandom);
      else w[31:30] = last ? 2'd2 : 2'($urandom_range(0, 1));
      if (w[31:30] == 2'd2) w[7:0] = word_tag;
      else w[20:13] = word_tag;
      chain_valid <= 1'b1;
      chain_data  <= w;
      chain_last  <= odd ? ($urandom_range(0, 3) == 0) : last;
    end else begin
      logic [255:0] w = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      if (last) begin
        w[`TAK_EE_TYPE]  = 1'b1;
        w[`TAK_EE_TAG]   = word_tag;
        w[`TAK_EE_FLAGS] = pick_flags(force_flag);
      end else begin
        w[`TAK_TK_TYPE] = 1'b0;
        w[`TAK_TK_TAG]  = word_tag;
      end
      trk_valid <= 1'b1;
      trk_data  <= w;
      trk_last  <= last;
    end
    remaining[t]--;
    word_idx[t]++;
  endtask

  // Reference step on the inputs sampled at this edge, then the next inputs
  read_t read_q[$];
  bit reset_seen = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Read results, once the reset has cleared the random start state
    if (rd_valid && reset_seen) begin
      if (read_q.size() == 0) begin
        $error("rd_valid without a read at cycle %0d", cycle);
        errors++;
      end else begin
        read_t r;
        int lat;
        r   = read_q.pop_front();
        lat = int'(cycle - r.issued);
        if (latency < 0) latency = lat;
        if (lat != latency) begin
          $error("read latency %0d, earlier %0d", lat, latency);
          errors++;
        end
        if (rd_data !== r.data) begin
          $error("read tap %0d pos %0d word %0d: got %h exp %h at cycle %0d", r.tap, r.pos, r.word,
                 rd_data, r.data, cycle);
          errors++;
        end
        cnt_reads++;
        if (r.data != 0) cnt_read_data++;
      end
    end
    if (read_q.size() > 0 && cycle - read_q[0].issued > MAX_LATENCY) begin
      $error("read issued at cycle %0d never completed", read_q[0].issued);
      errors++;
      void'(read_q.pop_front());
    end
    if (rst_n && rd_req) begin
      read_t r;
      r.data = predict_read(int'(tap_sel), int'(rd_pos), int'(rd_word));
      r.issued = cycle;
      r.tap = tap_sel;
      r.pos = rd_pos;
      r.word = rd_word;
      read_q.push_back(r);
    end

    if (tap_sel != last_sel) begin
      sel_cycle = cycle;
      last_sel  = tap_sel;
    end

    if (!rst_n) reset_seen = 1;

    // Reference
    if (rst_n && (hit_valid != 0 || mon_valid || trk_valid || chain_valid)) word_cycle = cycle;
    if (!rst_n) begin
      model_clear();
      change_cycle = cycle;
      release_edge = -10;
    end else if (spy_release) begin
      if (!m_frozen && ((trk_valid && flagged_end(
              trk_data, trk_last, freeze_mask
          )) || (mon_valid && flagged_mon(
              mon_data, mon_last, freeze_mask
          ))))
        cnt_races++;
      for (int t = 0; t < TAPS; t++) snap_total[t] = total[t];
      snap_frozen  = m_frozen;
      release_edge = cycle;
      model_clear();
      change_cycle = cycle;
      cnt_releases++;
    end else if (!m_frozen) begin
      bit trk_freeze;
      bit mon_freeze;
      if (hit_valid == 8'hFF && mon_valid && trk_valid && chain_valid) cnt_full_cycles++;
      for (int t = 0; t < `TAK_LAYERS; t++) begin
        if (hit_valid[t]) begin
          model_record(t, {hit_last[t], hit_tag[t*8+:8], 224'd0, hit_data[t*32+:32]},
                       hit_event[t*8+:8], 1'b1, hit_key[t]);
        end
      end
      if (mon_valid) begin
        model_record(TAP_MON, {mon_last, 8'd0, 224'd0, mon_data}, word_name(mon_data), 1'b1, -1);
      end
      if (chain_valid) begin
        model_record(TAP_CHAIN, {chain_last, 8'd0, 224'd0, chain_data}, word_name(chain_data), 1'b1,
                     -1);
        if (chain_data[31:30] == 2'd3 || chain_last != (chain_data[31:30] == 2'd2)) cnt_chain_odd++;
      end
      trk_freeze = trk_valid && flagged_end(trk_data, trk_last, freeze_mask);
      mon_freeze = mon_valid && flagged_mon(mon_data, mon_last, freeze_mask);
      if (trk_valid) begin
        model_record(TAP_TRK, {trk_last, 8'd0, trk_data},
                     trk_data[`TAK_EE_TYPE] ? trk_data[`TAK_EE_TAG] : trk_data[`TAK_TK_TAG], 1'b1,
                     -1);
      end
      if (mon_valid && mon_last && !mon_freeze && mon_data[28:24] != 0) cnt_faults_outside++;
      if (trk_freeze || mon_freeze) begin
        // The m_track word names the failing event when both freeze in one cycle
        m_frozen = 1;
        m_fail_tag = trk_freeze ? trk_data[`TAK_EE_TAG] : mon_data[`TAK_ME_TAG];
        change_cycle = cycle;
        cnt_freezes++;
        if (!trk_freeze) cnt_mon_freezes++;
        if (trk_freeze && mon_freeze && trk_data[`TAK_EE_TAG] != mon_data[`TAK_ME_TAG]) cnt_both++;
      end
      if (trk_valid && !trk_freeze) begin
        if (trk_last && trk_data[`TAK_EE_TYPE]) begin
          logic [31:0] flags;
          flags = trk_data[`TAK_EE_FLAGS];
          if (flags[12:0] != 0) cnt_outside++;
          else if ((flags[31:13] & freeze_mask[31:13]) != 0) cnt_upper_only++;
        end
      end
    end

    // Next inputs, with random event fields on idle layers
    hit_valid   <= '0;
    hit_event   <= {$urandom, $urandom};
    hit_first   <= 8'($urandom);
    mon_valid   <= 1'b0;
    trk_valid   <= 1'b0;
    chain_valid <= 1'b0;
    spy_release <= 1'b0;
    if (reset_left > 0) begin
      rst_n <= 1'b0;
      reset_left--;
      read_q.delete();
      if ($urandom_range(0, 1) == 0) restart_sources();
    end else begin
      bit raced;
      raced = 0;
      rst_n <= 1'b1;
      if (race_req && freeze_mask[12:0] != 0) begin
        // The freezing word and the release in one cycle
        if (remaining[TAP_TRK] == 0) void'(open_event(TAP_TRK, 1));
        remaining[TAP_TRK] = 1;
        emit(TAP_TRK, 1);
        spy_release <= 1'b1;
        race_req = 0;
        release_req = 0;
        raced = 1;
      end else if (release_req) begin
        spy_release <= 1'b1;
        release_req = 0;
      end else if (both_req) begin
        // Freezing end-event words on m_track and m_mon in one cycle
        if (remaining[TAP_TRK] == 0) void'(open_event(TAP_TRK, 1));
        if (remaining[TAP_MON] == 0) void'(open_event(TAP_MON, 1));
        remaining[TAP_TRK] = 1;
        remaining[TAP_MON] = 1;
        emit(TAP_TRK, 1);
        emit(TAP_MON, 1);
        both_req = 0;
        raced = 1;
      end
      if (traffic_on) begin
        for (int t = 0; t < TAPS; t++) begin
          if ((t == TAP_TRK || t == TAP_MON) && raced) continue;
          if ($urandom_range(0, 99) < valid_pct) begin
            if (remaining[t] == 0 && !open_event(t, 0)) continue;
            emit(t, 0);
          end
        end
      end
    end
  end

  // Status of the selected tap, whenever nothing has moved for a while. The tap select is
  // taken as sampled at the last edge, because the sequence below may change it at this negedge.
  always @(negedge clk) begin
    if (rst_n && reset_left == 0 && cycle - change_cycle >= SETTLE && cycle - sel_cycle >= 2 &&
        (m_frozen || cycle - word_cycle >= SETTLE)) begin
      status_t exp;
      status_t got;
      exp = predict_status(int'(last_sel));
      got = {
        frozen, fail_tag, sel_wrapped, sel_next_pos, sel_overwritten, sel_missing, sel_fail_pos
      };
      cnt_status_checks++;
      if (got !== exp) begin
        $error("status tap %0d at cycle %0d: got %h exp %h", last_sel, cycle, got, exp);
        errors++;
      end
    end
  end

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic issue_read(int tap, int pos, int word, bit hold_req);
    tap_sel = 4'(tap);
    rd_pos  = 16'(pos);
    rd_word = 4'(word);
    rd_req  = 1'b1;
    @(negedge clk);
    if (!hold_req) rd_req = 1'b0;
  endtask

  task automatic drain_reads();
    rd_req = 1'b0;
    while (read_q.size() > 0) @(negedge clk);
  endtask

  function automatic int pick_word(int tap);
    int r = $urandom_range(0, 9);
    if (r == 0) return $urandom_range(0, 15);
    if (tap == TAP_TRK) return $urandom_range(0, 8);
    return $urandom_range(0, 1);
  endfunction

  function automatic int pick_pos(int tap);
    int r = $urandom_range(0, 19);
    longint n = (tap < TAPS) ? total[tap] : 0;
    if (r == 0) return $urandom_range(DEPTH, 65535);
    if (r == 1) return DEPTH;
    if (r == 2 && n > 0) return int'((n - 1) % DEPTH);
    if (r == 3) return int'(n % DEPTH);
    if (n > 0 && n < DEPTH && r < 16) return $urandom_range(0, int'(n) - 1);
    return $urandom_range(0, DEPTH - 1);
  endfunction

  // Look at a frozen spy: every tap select, random reads and one full sweep
  task automatic inspect();
    int order[$];
    int sweep_tap;
    int sweep_words;
    for (int s = 0; s < 16; s++) order.push_back(s);
    order.shuffle();
    foreach (order[s]) begin
      tap_sel = 4'(order[s]);
      idle(3);
      if (order[s] < TAPS) begin
        status_t st = predict_status(order[s]);
        if (st.missing) cnt_missing++;
        else if (st.overwritten) cnt_overwritten++;
        else cnt_found++;
        if (st.wrapped) cnt_wrapped++;
      end
    end
    repeat ($urandom_range(
        20, 80
    )) begin
      int tap = ($urandom_range(
          0, 9
      ) == 0) ? $urandom_range(
          TAPS, 15
      ) : $urandom_range(
          0, TAPS - 1
      );
      issue_read(tap, pick_pos(tap), pick_word(tap), $urandom_range(0, 2) == 0);
    end
    drain_reads();
    if ($urandom_range(0, 2) == 0) begin
      sweep_tap   = $urandom_range(0, TAPS - 1);
      sweep_words = (sweep_tap == TAP_TRK) ? 9 : 2;
      for (int p = 0; p < DEPTH; p++) begin
        for (int w = 0; w < sweep_words; w++) issue_read(sweep_tap, p, w, 1);
      end
      drain_reads();
    end
  endtask

  function automatic logic [31:0] pick_mask();
    int r = $urandom_range(0, 99);
    if (r < mask_upper_pct) return {19'($urandom), 13'd0};
    r = $urandom_range(0, 99);
    if (r < 30) return 32'(1 << $urandom_range(0, 12));
    if (r < 40) return 32'(1 << $urandom_range(20, 24));
    if (r < 65) return $urandom;
    if (r < 80) return 32'hFFFF_FFFF;
    return {$urandom, 13'd0} | 32'(1 << $urandom_range(0, 12));
  endfunction

  initial begin
    longint frozen_wait;
    int action;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 100000;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 60;
    if (!$value$plusargs("flag=%d", flag_pct)) flag_pct = 3;
    if (!$value$plusargs("long=%d", long_permille)) long_permille = 10;
    if (!$value$plusargs("edge=%d", edge_permille)) edge_permille = 0;
    if (!$value$plusargs("mon_off=%d", mon_off_pct)) mon_off_pct = 15;
    if (!$value$plusargs("closed=%d", closed_pct)) closed_pct = 15;
    if (!$value$plusargs("window=%d", window)) window = 4;
    if (!$value$plusargs("reset=%d", reset_permille)) reset_permille = 0;
    if (!$value$plusargs("release=%d", release_permille)) release_permille = 1;
    if (!$value$plusargs("race=%d", race_permille)) race_permille = 0;
    if (!$value$plusargs("both=%d", both_permille)) both_permille = 0;
    if (!$value$plusargs("mask_upper=%d", mask_upper_pct)) mask_upper_pct = 10;
    if (!$value$plusargs("min_freezes=%d", min_freezes)) min_freezes = 2;
    if (!$value$plusargs("need_overwritten=%d", need_overwritten)) need_overwritten = 0;
    if (!$value$plusargs("need_missing=%d", need_missing)) need_missing = 0;
    if (!$value$plusargs("need_race=%d", need_race)) need_race = 0;
    if (!$value$plusargs("need_outside=%d", need_outside)) need_outside = 0;
    if (!$value$plusargs("need_reset=%d", need_reset)) need_reset = 0;
    if (!$value$plusargs("need_mon_freezes=%d", need_mon_freezes)) need_mon_freezes = 0;
    if (!$value$plusargs("need_both=%d", need_both)) need_both = 0;
    void'($urandom(seed));

    restart_sources();
    model_clear();
    reset_left  = 5;
    freeze_mask = pick_mask();
    idle(8);
    traffic_on = 1;

    while (cycle < max_cycles && errors == 0) begin
      @(negedge clk);

      if (m_frozen) begin
        // Traffic goes on for a while and must leave the frozen buffers alone
        frozen_wait = $urandom_range(SETTLE, 300);
        if ($urandom_range(0, 1) == 0) traffic_on = 0;
        idle(int'(frozen_wait));
        inspect();
        traffic_on = 1;
        idle($urandom_range(0, 20));
        action = $urandom_range(0, 5);
        if (action == 0) begin
          // A read one cycle before the release still sees the frozen buffer
          release_req = 1;
          issue_read($urandom_range(0, TAPS - 1), $urandom_range(0, DEPTH - 1), 0, 0);
          idle(2);
          continue;
        end else if (action == 1) begin
          // A read in the release cycle too
          release_req = 1;
          @(negedge clk);
          issue_read(TAP_TRK, $urandom_range(0, DEPTH - 1), $urandom_range(0, 8), 0);
          idle(2);
          continue;
        end else if (action == 2) begin
          // and in the cycle after it, the first one that the release clears in the status
          release_req = 1;
          idle(2);
          issue_read($urandom_range(0, TAPS - 1), $urandom_range(0, DEPTH - 1), 1, 0);
          cnt_read_after++;
          idle(2);
          continue;
        end
        if (race_permille > 0 && $urandom_range(0, 3) == 0) begin
          freeze_mask = pick_mask() | 32'(1 << $urandom_range(0, 12));
          race_req = 1;
        end else begin
          release_req = 1;
        end
        idle(2);
        if ($urandom_range(0, 3) == 0) freeze_mask = pick_mask();
        continue;
      end

      // Recording, one action at a time
      action = $urandom_range(0, 999);
      if (action < 2) begin
        traffic_on = 0;
        idle($urandom_range(SETTLE + 2, 30));
        traffic_on = 1;
      end else if (action < 7) begin
        tap_sel = 4'($urandom);
      end else if (action < 9) begin
        freeze_mask = pick_mask();
      end else if (action < 14) begin
        issue_read($urandom_range(0, 15), pick_pos(0), pick_word(0), 0);
      end else if (action < 14 + release_permille) begin
        drain_reads();
        release_req = 1;
        idle(2);
      end else if (action < 14 + release_permille + reset_permille) begin
        drain_reads();
        reset_left = $urandom_range(1, 6);
        cnt_resets++;
        idle(reset_left + 2);
      end else if (action < 14 + release_permille + reset_permille + race_permille &&
                   freeze_mask[12:0] != 0) begin
        drain_reads();
        race_req = 1;
        idle(2);
      end else if (action < 14 + release_permille + reset_permille + race_permille + both_permille &&
                   freeze_mask[12:0] != 0 && freeze_mask[24:20] != 0) begin
        drain_reads();
        both_req = 1;
        idle(2);
      end
    end
    traffic_on = 0;
    drain_reads();
    idle(SETTLE + 4);

    $display("cycles %0d, freezes %0d, releases %0d, resets %0d, release races %0d", cycle,
             cnt_freezes, cnt_releases, cnt_resets, cnt_races);
    $display(
        "freezes by m_mon alone %0d, by both ports with two tags %0d, chain faults outside the mask %0d, odd s_chain words %0d",
        cnt_mon_freezes, cnt_both, cnt_faults_outside, cnt_chain_odd);
    $display("events over %0d words %0d, cycles with every tap writing %0d", DEPTH, cnt_long,
             cnt_full_cycles);
    $display("flags outside the mask %0d, upper flags only %0d", cnt_outside, cnt_upper_only);
    $display(
        "status checks %0d: failing event found %0d, overwritten %0d, missing %0d, wrapped %0d",
        cnt_status_checks, cnt_found, cnt_overwritten, cnt_missing, cnt_wrapped);
    $display("reads %0d (%0d nonzero), reads just after a release %0d, latency %0d", cnt_reads,
             cnt_read_data, cnt_read_after, latency);
    $display("layer events begun without a tlast before %0d, words going on after a tlast %0d",
             cnt_begin_inside, cnt_go_on_after_last);

    if (cnt_freezes < min_freezes) begin
      $error("%0d freezes, %0d needed", cnt_freezes, min_freezes);
      errors++;
    end
    if (cnt_overwritten < need_overwritten) begin
      $error("no overwritten failing event seen");
      errors++;
    end
    if (cnt_missing < need_missing) begin
      $error("no missing failing event seen");
      errors++;
    end
    if (cnt_races < need_race) begin
      $error("no release in a freeze cycle");
      errors++;
    end
    if (cnt_outside < need_outside) begin
      $error("no flag outside the mask seen");
      errors++;
    end
    if (cnt_resets < need_reset) begin
      $error("no reset during recording");
      errors++;
    end
    if (cnt_mon_freezes < need_mon_freezes) begin
      $error("%0d freezes by m_mon alone, %0d needed", cnt_mon_freezes, need_mon_freezes);
      errors++;
    end
    if (cnt_both < need_both) begin
      $error("%0d freezes by both ports with two tags, %0d needed", cnt_both, need_both);
      errors++;
    end
    if (valid_pct >= 50 && (cnt_begin_inside == 0 || cnt_go_on_after_last == 0)) begin
      $error("layer events never began apart from a tlast");
      errors++;
    end
    if (cnt_status_checks == 0 || cnt_read_data == 0) begin
      $error("nothing checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
