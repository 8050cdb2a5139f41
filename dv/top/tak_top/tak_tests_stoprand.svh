// Random stops, restarts, cuts and flushes at the hit inputs, judged by the model

  // Every round sends a few events with all layers started together in
  // slots, so that at any moment the layers are inside the same event or
  // between two. A run set or a flush then finds every layer at the same
  // next tag, and the expected tag taken after it does not depend on when
  // the block starts the event. Slots are long enough that a layer which
  // drops the rest of an event while it joins never waits for a later
  // slot for longer than a third of the timeout, so that the timeout only
  // closes the layers that the round holds back on purpose, and rounds with
  // a timeout under 200 cycles send the same number of words on every layer.
  // Outcomes that the specification leaves to the block's timing, E kept or
  // forgotten at a run set after a drained stop and TAG_AHEAD beside a layer
  // finished at a stop, are left to the model's outcomes.
  localparam int SR_ZERO = 0;
  localparam int SR_TIGHT = 1;
  localparam int SR_MEDIUM = 2;

  localparam int SR_PLAIN = 0;
  localparam int SR_STOP_LONG = 1;
  localparam int SR_STOP_QUICK = 2;
  localparam int SR_STOP_MEDIUM = 3;
  localparam int SR_FLICKER = 4;
  localparam int SR_FLUSH = 5;
  localparam int SR_FLUSH_STOP = 6;
  localparam int SR_START_MID = 7;
  localparam int SR_ACTIONS = 8;

  localparam int SR_AT_RANDOM = 0;
  localparam int SR_AT_TLAST = 1;
  localparam int SR_AT_GAP = 2;
  localparam int SR_AT_END = 3;

  localparam int SR_NEXT = 0;
  localparam int SR_AHEAD = 1;
  localparam int SR_BEHIND = 2;
  localparam int SR_UNRELATED = 3;

  string     sr_action_names[SR_ACTIONS] = '{"plain", "stop_long", "stop_quick", "stop_medium", "flicker", "flush",
                                             "flush_stop", "start_mid"};
  string     sr_point_names[4] = '{"random cycle", "after a tlast", "between slots", "after the traffic"};
  string     sr_restart_names[4] = '{"next tag", "tags ahead", "tags behind", "unrelated tag"};

  // Words taken on each lane since the round's events were queued, and the
  // round in which a lane took the tlast of a tag
  bit        sr_logging = 0;
  bit        sr_trace = 0;
  int        sr_round_id = 0;
  int        sr_accepted[8];
  int        sr_tlast_id[8][256];

  always @(posedge clk)
    if (rst_n && sr_logging)
      for (int l = 0; l < 8; l++)
        if (hit_valid[l] && s_hit_tready[l]) begin
          sr_accepted[l]++;
          if (hit_last[l]) sr_tlast_id[l][hit_tag[l]] = sr_round_id;
          if (sr_trace) $display("cycle %0d: layer %0d takes tag %0d%s", cycle, l, hit_tag[l], hit_last[l] ? " tlast" : "");
        end

  // Trace with +trace_words
  int sr_seen_state = -1;
  always @(posedge clk)
    if (rst_n && sr_trace) begin
      int state;
      state = tak_model_instances() * 10000 + tak_model_track_avail() * 10 + tak_model_idle();
      if (state != sr_seen_state)
        $display("cycle %0d: model outcomes %0d, m_track words %0d, idle %0d", cycle, tak_model_instances(),
                 tak_model_track_avail(), tak_model_idle());
      sr_seen_state = state;
    end

  always @(posedge clk)
    if (rst_n && sr_trace && m_track_tvalid && track_ready && m_track_tlast)
      $display("cycle %0d: m_track end-event word %s", cycle, sb.end_fields(m_track_tdata));

  // The round's events, their slots and the words each lane sends of them
  tak_event  sr_events[$];
  longint    sr_slots[$];
  int        sr_ends[$];
  int        sr_words[8][$];
  int        sr_timeout = 0;
  int        sr_class = SR_ZERO;
  bit [7:0]  sr_last_tag;
  bit        sr_need_flush = 0;
  bit        sr_last_ended = 1;
  int        sr_end_mark = 0;
  bit        sr_open_restart = 0;
  int        sr_pause_limit = 0;
  int        sr_odd_percent = 5;
  bit        sr_no_behind = 0;
  bit        sr_no_cut_tail = 0;

  // Layers held back after events they skip, until the block has closed
  // those events by the timeout
  int        sr_watchers = 0;
  int        sr_hold_lane[$];
  bit [7:0]  sr_hold_first[$];
  int        sr_hold_count[$];
  bit        sr_hold_done[$];
  longint    sr_hold_slot[$];

  // Tally for the summary
  int        sr_action_count[SR_ACTIONS];
  int        sr_point_count[4];
  int        sr_restart_count[4];
  int        sr_class_count[3];
  int        sr_holds = 0;
  int        sr_fallbacks = 0;
  int        sr_silent = 0;
  int        sr_odd_near = 0;
  int        sr_odd_far = 0;
  int        sr_cut_tails = 0;
  int        sr_flushes = 0;
  int        sr_commits = 0;
  int        sr_quick_sets = 0;

  function automatic int sr_timeout_class(int timeout);
    if (timeout == 0) return SR_ZERO;
    if (timeout < 200) return SR_TIGHT;
    return SR_MEDIUM;
  endfunction

  function automatic int sr_draw_timeout();
    int pick = urange(0, 99);
    if (pick < 35) return 0;
    if (pick < 60) return urange(32, 96);
    return urange(240, 900);
  endfunction

  // Cycles a layer needs for its words of the event, at most
  function automatic int sr_duration(tak_event ev);
    int longest = 0;
    for (int l = 0; l < 8; l++) begin
      int span;
      if (ev.skip[l]) continue;
      span = ev.start_gap[l] + (ev.hits[l].size() + 1) * (1 + ev.word_gap_max) + ev.end_gap[l];
      if (span > longest) longest = span;
    end
    return longest + 6;
  endfunction

  // Tight rounds send the same number of hits on every layer without
  // gaps, so that every layer's tlast comes in the same cycle
  function automatic tak_event sr_event(bit [7:0] tag, int tight_hits);
    tak_event ev;
    if (sr_class == SR_TIGHT) begin
      int lengths[8] = '{default: tight_hits};
      ev = run_event(tag, lengths);
      return ev;
    end
    ev = gen.random_event(tag, urange(0, 2), shadow1[15:0]);
    ev.word_gap_percent = 15;
    ev.word_gap_max = 2;
    foreach (ev.end_gap[l]) ev.end_gap[l] = chance(10) ? urange(1, 4) : 0;
    while (sr_duration(ev) > sr_pause_limit) begin
      int longest = 0;
      for (int l = 1; l < 8; l++) if (ev.hits[l].size() > ev.hits[longest].size()) longest = l;
      void'(ev.hits[longest].pop_back());
    end
    return ev;
  endfunction

  // One word with a foreign tag, 1 to 4 or 5 to 127 after the event's
  function automatic void sr_odd_word(tak_event ev, int layer, bit first_event);
    int low = first_event ? 1 : 0;
    while (ev.hits[layer].size() < low + 1) gen.add_noise(ev, layer);
    ev.odd_index[layer] = urange(low, ev.hits[layer].size() - 1);
    if (chance(50)) begin
      ev.odd_tag[layer] = ev.tag + 8'(urange(1, 4));
      sr_odd_near++;
    end else begin
      ev.odd_tag[layer] = ev.tag + 8'(urange(5, 127));
      sr_odd_far++;
    end
  endfunction

  function automatic void sr_note_words(tak_event ev);
    for (int l = 0; l < 8; l++) sr_words[l].push_back(ev.skip[l] ? 0 : ev.hits[l].size() + 1);
  endfunction

  function automatic void sr_clear_round();
    sr_events.delete();
    sr_slots.delete();
    sr_ends.delete();
    foreach (sr_words[l]) sr_words[l].delete();
    sr_accepted = '{default: 0};
  endfunction

  // Queue the events in their slots. Lanes held back get their words
  // after the skipped events marked, so that they wait for the release.
  task automatic sr_queue(longint start, int pauses[$]);
    longint slot = start;
    foreach (sr_events[e]) begin
      tak_event ev = sr_events[e];
      int queued[8];
      int length = sr_duration(ev);
      for (int l = 0; l < 8; l++) queued[l] = hit_queue[l].size();
      sb.first_in[ev.tag] = -1;
      sb.first_out[ev.tag] = -1;
      send(ev, slot);
      sr_note_words(ev);
      // The lane's first word after the skipped events waits for the
      // release, and the words behind it keep their slots
      foreach (sr_hold_lane[h])
        if (int'(8'(ev.tag - sr_hold_first[h])) == sr_hold_count[h] && !sr_hold_done[h]) begin
          int lane = sr_hold_lane[h];
          if (hit_queue[lane].size() > queued[lane]) begin
            sr_hold_slot[h] = hit_queue[lane][queued[lane]].not_before;
            hit_queue[lane][queued[lane]].not_before = CUT_HELD;
          end
        end
      sr_slots.push_back(slot);
      sr_ends.push_back(int'(slot - start) + length);
      slot += length + pauses[e];
    end
  endtask

  // ------------------------------------------------------------------
  // Held lanes
  // ------------------------------------------------------------------
  function automatic void sr_release(int index, bit fallback);
    int lane = sr_hold_lane[index];
    if (sr_hold_done[index]) return;
    sr_hold_done[index] = 1;
    foreach (hit_queue[lane][i])
      if (hit_queue[lane][i].not_before == CUT_HELD)
        hit_queue[lane][i].not_before = sr_hold_slot[index] > cycle ? sr_hold_slot[index] : cycle;
    // The model may still wait to run the cut events, for a commit, so
    // only the cuts of events that never ran are taken back
    if (fallback) begin
      for (int i = 0; i < sr_hold_count[index]; i++) void'(tak_model_timeout_cancel(int'(sr_hold_first[index] + 8'(i))));
      sr_fallbacks++;
    end
    if (verbose)
      $display("cycle %0d: layer %0d released after events %0d to %0d%s", cycle, lane, sr_hold_first[index],
               sr_hold_first[index] + 8'(sr_hold_count[index] - 1), fallback ? ", which never ran" : "");
  endfunction

  function automatic bit sr_holding();
    foreach (sr_hold_done[h]) if (!sr_hold_done[h]) return 1;
    return 0;
  endfunction

  // STATUS[31:24] names the open event, or the next one when none is
  // open, so a tag 1 to 4 past the last skipped event shows it has ended
  task automatic sr_watch_hold();
    bit [7:0] last = sr_hold_first[0] + 8'(sr_hold_count[0] - 1);
    while (!sr_hold_done[0]) begin
      bit [31:0] status;
      clocks(2);
      if (sr_hold_done[0]) break;
      reg_read(`TAK_R_STATUS, status);
      if (8'(status[31:24] - last) inside {[1 : 4]}) sr_release(0, 0);
    end
    sr_watchers--;
  endtask

  function automatic void sr_forget_holds();
    sr_hold_lane.delete();
    sr_hold_first.delete();
    sr_hold_count.delete();
    sr_hold_done.delete();
    sr_hold_slot.delete();
  endfunction

  // ------------------------------------------------------------------
  // Bounded waits
  // ------------------------------------------------------------------
  function automatic bit sr_lane_busy(int lane);
    if (hit_valid[lane]) return 1;
    return hit_queue[lane].size() > 0 && hit_queue[lane][0].not_before != CUT_HELD;
  endfunction

  function automatic bit sr_lanes_busy();
    for (int l = 0; l < 8; l++) if (sr_lane_busy(l)) return 1;
    return 0;
  endfunction

  task automatic sr_wait_lanes(string what, int limit);
    longint deadline = cycle + limit;
    while (sr_lanes_busy() && cycle < deadline) @(posedge clk);
    if (sr_lanes_busy()) stop_fail($sformatf("%s: hit words still queued after %0d cycles", what, limit));
  endtask

  task automatic sr_wait_flush(string what);
    bit [31:0] status;
    longint deadline = cycle + 4000;
    do reg_read(`TAK_R_STATUS, status); while (status[2] && cycle < deadline);
    if (status[2]) stop_fail($sformatf("%s: flush still busy after 4000 cycles", what));
  endtask

  // Every lane sent all it may send. Held lanes are released by their
  // watchers once the block has closed the skipped events, or here when
  // run is clear and the block went idle without running them.
  task automatic sr_finish_traffic(string what);
    longint deadline = cycle + 40000 + 6 * sr_timeout;
    sr_wait_lanes(what, 40000);
    while (sr_holding() && cycle < deadline) begin
      bit [31:0] status;
      clocks(50);
      if (tb_run || !sr_holding()) continue;
      reg_read(`TAK_R_STATUS, status);
      if (status[0] && !status[2]) begin
        clocks(100);
        reg_read(`TAK_R_STATUS, status);
        if (status[0] && sr_holding())
          foreach (sr_hold_done[h]) sr_release(h, 1);
      end
    end
    if (sr_holding()) stop_fail($sformatf("%s: a held layer's skipped events were not closed by the timeout", what));
    sr_wait_lanes(what, 40000);
  endtask

  // Every word the model expects seen, and nothing more for a while. While
  // the model keeps several outcomes, one of them may have nothing left
  // until the block's next word drops it, so the quiet interval starts
  // over whenever an outcome still owes words.
  task automatic sr_drain(string what);
    longint deadline = cycle + 40000;
    int quiet = 0;
    while (quiet < 400 && cycle < deadline) begin
      @(posedge clk);
      quiet = sb.drained() ? quiet + 1 : 0;
    end
    if (quiet < 400)
      stop_fail($sformatf("%s: %0d m_track and %0d m_mon words expected by the model were not sent", what,
                          tak_model_track_avail(), tak_model_mon_avail()));
  endtask

  // ------------------------------------------------------------------
  // Points in the traffic
  // ------------------------------------------------------------------
  task automatic sr_wait_point(int point, int index, int lane, string what);
    longint start = sr_slots[0];
    case (point)
      SR_AT_RANDOM: begin
        longint at = start + longint'(urange(10, sr_ends[sr_ends.size() - 1]));
        while (cycle < at) @(posedge clk);
      end
      SR_AT_TLAST: begin
        bit [7:0] tag = sr_events[index].tag;
        longint deadline = sr_slots[index] + sr_ends[index] + 3000 + 6 * sr_timeout;
        for (int k = 0; k < 8 && sr_events[index].skip[lane]; k++) lane = (lane + 1) % 8;
        while (sr_tlast_id[lane][tag] != sr_round_id && cycle < deadline) @(posedge clk);
        clocks(urange(0, 2));
      end
      SR_AT_GAP: begin
        while (cycle < start + sr_ends[index]) @(posedge clk);
        clocks(urange(0, 6));
      end
      default: sr_wait_lanes(what, 40000);
    endcase
  endtask

  // Slot of the latest event begun by now
  function automatic int sr_slot_now();
    int index = -1;
    foreach (sr_slots[e]) if (sr_slots[e] <= cycle) index = e;
    return index;
  endfunction

  // Every lane between two events, and no slot about to begin. A run set
  // that finds some layers pushing the rest of an event that others drop
  // while they join would leave the event that counts the dropped words to
  // the block's start timing, so once the slot after the clear has begun a
  // run set waits for this.
  task automatic sr_wait_between();
    longint deadline = cycle + 20000;
    forever begin
      bit busy = 0;
      bit soon = 0;
      for (int l = 0; l < 8; l++) if (lane_in_event[l] || (hit_valid[l] && !hit_last[l])) busy = 1;
      foreach (sr_slots[e]) if (sr_slots[e] > cycle - 2 && sr_slots[e] <= cycle + 12) soon = 1;
      if ((!busy && !soon) || cycle >= deadline) break;
      @(posedge clk);
    end
    if (cycle >= deadline) stop_fail("no lane quiet between events within 20000 cycles");
  endtask

  // Run set again soon after the clear. From the clear to the set the
  // model keeps, next to its own outcome, one with E kept where it has
  // drained the stop, and one with a layer not yet finished where it has
  // finished a layer whose words the port dropped, because the block may
  // not have reached either state by the time run is set.
  task automatic sr_set_again(int delay, int clear_slot);
    longint deadline;
    clocks(delay);
    if (clear_slot + 1 < sr_slots.size() && cycle + 8 >= sr_slots[clear_slot + 1]) sr_wait_between();
    // The model holds at most four outcomes, and its copies of finished
    // layers go 16 cycles after the finish
    deadline = cycle + 40;
    while (tak_model_instances() > 2 && cycle < deadline) @(posedge clk);
    set_run(1);
    sr_quick_sets++;
  endtask

  // A layer inside an event at the stop never sends the rest of it
  function automatic void sr_cut_tail();
    int lanes[$];
    for (int l = 0; l < 8; l++)
      if (lane_in_event[l] && !(hit_valid[l] && hit_last[l]))
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            lanes.push_back(l);
            break;
          end
    if (lanes.size() == 0) return;
    begin
      int lane = lanes[urange(0, lanes.size() - 1)];
      while (hit_queue[lane].size() > 0) begin
        hit_item_t item = hit_queue[lane].pop_front();
        if (item.last) break;
      end
      sr_cut_tails++;
      sr_need_flush = 1;
      if (verbose) $display("cycle %0d: layer %0d never sends the rest of its event", cycle, lane);
    end
  endfunction

  task automatic sr_close_lanes(string what);
    bit any = 0;
    for (int l = 0; l < 8; l++)
      if (lane_in_event[l] && !hit_valid[l] && hit_queue[l].size() == 0) begin
        hit_item_t item;
        item.data = with_parity(32'h0);
        item.tag = hit_tag[l];
        item.last = 1;
        item.gap = 0;
        item.not_before = cycle;
        hit_queue[l].push_back(item);
        any = 1;
      end
    if (!any) return;
    sr_wait_lanes(what, 2000);
    clocks(30);
  endtask

  // ------------------------------------------------------------------
  // Flushes
  // ------------------------------------------------------------------
  task automatic sr_flush_write(bit run_after, bit clear, string what);
    bit [31:0] status;
    bit [31:0] commit_value;
    longint deadline = cycle + 2000;
    hit_hold = 1;
    while (hit_valid.or() != 0 && cycle < deadline) @(posedge clk);
    if (hit_valid.or() != 0) stop_fail($sformatf("%s: a hit word waits for 2000 cycles before the flush", what));
    foreach (sr_hold_done[h]) sr_release(h, 1);
    flush_prefix = 1;
    reg_write(`TAK_R_CTRL, {29'h0, clear, 1'b1, run_after});
    sr_wait_flush(what);
    deadline = cycle + 20000;
    while ((m_track_tvalid || m_mon_tvalid) && cycle < deadline) @(posedge clk);
    if (m_track_tvalid || m_mon_tvalid) stop_fail($sformatf("%s: outputs still valid 20000 cycles after the flush", what));
    clocks(2);
    flush_prefix = 0;
    sb.flush_done();
    reg_read(`TAK_R_STATUS, status);
    reg_read(`TAK_R_COMMIT, commit_value);
    sb.flush_sync(status[15:8], commit_value);
    sr_flushes++;
  endtask

  // Flush between rounds, with every lane quiet
  task automatic sr_flush_idle(string what);
    sr_flush_write(tb_run, chance(15), what);
    hit_hold = 0;
    clocks(30);
  endtask

  // Flush in the traffic. Lanes inside an event then send its rest, which
  // the port drops while they join, and the events that a lane had not
  // begun are sent again in new slots, so that a layer that had not
  // begun an event sends it while the others go on with the next.
  task automatic sr_flush_traffic(bit run_after, bit partial, string what);
    int next[8];
    int first = sr_events.size();
    longint deadline;
    tak_event rest[$];
    int pauses[$];
    sr_flush_write(run_after, chance(10), what);

    for (int l = 0; l < 8; l++) begin
      lane_budget[l] = 0;
      if (lane_in_event[l])
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            lane_budget[l] = i + 1;
            break;
          end
    end
    hit_hold = 0;
    deadline = cycle + 4000;
    while ((lane_budget.or() != 0 || hit_valid.or() != 0) && cycle < deadline) @(posedge clk);
    if (lane_budget.or() != 0 || hit_valid.or() != 0) stop_fail($sformatf("%s: tails not sent after the flush", what));
    foreach (hit_queue[l]) hit_queue[l].delete();
    clocks(30);
    lane_budget = '{default: -1};

    // Next event of each lane: the first that all its words so far come before
    for (int l = 0; l < 8; l++) begin
      int total = 0;
      next[l] = sr_events.size();
      foreach (sr_events[e]) begin
        if (sr_accepted[l] <= total) begin
          next[l] = e;
          break;
        end
        total += sr_words[l][e];
      end
      if (next[l] < first) first = next[l];
    end
    // Only a lane one event on from the others skips, and only where asked,
    // because the event then waits for that lane's next word
    for (int e = first; e < sr_events.size(); e++) begin
      tak_event ev = sr_events[e];
      for (int l = 0; l < 8; l++) begin
        ev.skip[l] = partial && e == first && next[l] == first + 1 && first + 1 < sr_events.size();
        if (e == first && ev.odd_index[l] == 0) ev.odd_index[l] = -1;
        if (e == first + 1 && ev.skip[l] == 0 && sr_events[first].skip[l] && ev.odd_index[l] == 0) ev.odd_index[l] = -1;
        ev.start_gap[l] = 0;
      end
      rest.push_back(ev);
      pauses.push_back(urange(2, 30));
    end
    if (verbose) $display("cycle %0d: after the flush the lanes go on at events %p of %0d", cycle, next, sr_events.size());
    sr_clear_round();
    sr_events = rest;
    if (rest.size() > 0) sr_queue(cycle + 20, pauses);
  endtask

  // ------------------------------------------------------------------
  // One round
  // ------------------------------------------------------------------
  task automatic sr_commit(bit eight, bit [7:0] tag);
    bit [31:0] m0 = mode0(eight ? urange(6, 8) : urange(4, 6), 8'h0, eight, chance(50), chance(60), 1, 16,
                          chance(40) ? 0 : urange(4, 8));
    reg_write(`TAK_R_MODE0, m0);
    reg_write(`TAK_R_MODE1, mode1(16'h0, 256));
    reg_write(`TAK_R_COMMIT, {23'h0, 1'b1, tag});
    schedule_pending = 1;
    schedule_by_tag = 1;
    schedule_tag = tag;
    schedule_next_eight = eight;
    sr_commits++;
  endtask

  function automatic bit sr_model_knows_tag();
    bit [31:0] status = tak_model_reg_read({20'h0, `TAK_R_STATUS});
    return status[31:24] != 0;
  endfunction

  task automatic sr_round(int round);
    string what = $sformatf("round %0d", round);
    int action;
    int point = SR_AT_END;
    int restart = SR_NEXT;
    int count = urange(3, 8);
    int tight_hits = urange(0, 4);
    int point_index = 0;
    int point_lane = 0;
    int pauses[$];
    bit [7:0] start_tag;
    bit [31:0] model_status;
    bit [31:0] status;
    bit committed = 0;
    bit old_eight;
    bit new_eight;
    bit six_sure;
    bit eight_sure;
    bit flushed_first = 0;
    bit stale = 0;
    bit fresh;
    int clear_slot;

    sr_round_id = round + 1;
    sr_forget_holds();
    sr_end_mark = end_log.size();

    // Restart relation after a stop, or the next tag while running
    if (!tb_run || sr_open_restart) begin
      int pick = urange(0, 99);
      restart = pick < 30 ? SR_NEXT : pick < 50 ? SR_AHEAD : pick < 75 ? SR_BEHIND : SR_UNRELATED;
      if (sr_open_restart && restart == SR_UNRELATED) restart = SR_BEHIND;
    end
    if (restart == SR_UNRELATED && (sr_need_flush || sr_model_knows_tag()) && tak_model_instances() > 1)
      restart = SR_NEXT;
    // With +no_behind a run never restarts behind a tag it may still know
    if (sr_no_behind && restart == SR_BEHIND && (tb_run || sr_model_knows_tag())) restart = SR_NEXT;
    case (restart)
      SR_AHEAD: start_tag = sr_last_tag + 8'(urange(2, 4));
      SR_BEHIND: start_tag = sr_last_tag - 8'(urange(0, 3));
      SR_UNRELATED: start_tag = sr_last_tag + 8'(urange(5, 250));
      default: start_tag = sr_last_tag + 8'd1;
    endcase
    fresh = tb_run ? (restart == SR_NEXT && sr_last_ended && !sr_open_restart) : !sr_model_knows_tag();
    sr_open_restart = 0;

    // A layer's tlast of the stop tag never came, or E is still known
    // where the next run starts at an unrelated tag: flush first. Where
    // the last round's events stopped at one that waits for a layer with
    // the timeout off, later events may stay behind it, so mostly flush.
    if (tak_model_instances() == 1 &&
        (sr_need_flush || (restart == SR_UNRELATED && sr_model_knows_tag()) || chance(5) ||
         (tb_run ? !sr_last_ended : sr_model_knows_tag()) && chance(60))) begin
      sr_flush_idle({what, ", flush before the round"});
      sr_need_flush = 0;
      flushed_first = 1;
      fresh = 1;
    end
    if (tak_model_instances() > 1) fresh = 0;

    // A lane whose tail was never sent ends that event with a lone tlast,
    // which the port pushes or drops before any word of the round
    sr_close_lanes(what);

    // A new timeout only with the block idle, so that no open event sees it change
    reg_read(`TAK_R_STATUS, status);
    if (status[0] && !status[2] && chance(40)) begin
      sr_timeout = sr_draw_timeout();
      reg_write(`TAK_R_TIMEOUT, sr_timeout);
    end
    sr_class = sr_timeout_class(sr_timeout);
    sr_class_count[sr_class]++;
    sr_pause_limit = sr_class == SR_MEDIUM ? (sr_timeout - 40) / 3 : 400;

    // Action, point and traffic shape
    begin
      int pick = urange(0, 99);
      if (!tb_run && chance(30)) action = SR_START_MID;
      else if (pick < 12) action = SR_PLAIN;
      else if (pick < 32) action = SR_STOP_LONG;
      else if (pick < 50) action = SR_STOP_QUICK;
      else if (pick < 62) action = SR_STOP_MEDIUM;
      else if (pick < 72) action = SR_FLICKER;
      else if (pick < 86) action = SR_FLUSH;
      else action = SR_FLUSH_STOP;
    end
    if (sr_class == SR_TIGHT && (action == SR_STOP_MEDIUM || action == SR_FLICKER)) action = SR_STOP_QUICK;
    if (sr_class == SR_TIGHT && action == SR_FLUSH_STOP) action = SR_FLUSH;
    if (tak_model_instances() > 1 && action != SR_PLAIN) action = SR_STOP_LONG;
    // The model keeps at most four outcomes, and a stop that finishes several
    // layers of an event left waiting by an earlier round forks one for each,
    // so quick run sets start only from a known expected tag
    if (!fresh && (action == SR_STOP_QUICK || action == SR_STOP_MEDIUM || action == SR_FLICKER ||
                   action == SR_START_MID))
      action = SR_STOP_LONG;
    // A quick run set forks the model, whose outcomes must then meet no event
    // that may take a pending commit. A commit whose event was dropped stays
    // pending, and its tag is far from this round's.
    model_status = tak_model_reg_read({20'h0, `TAK_R_STATUS});
    if (model_status[1]) begin
      bit [31:0] commit_value = tak_model_reg_read({20'h0, `TAK_R_COMMIT});
      stale = commit_value[8] && 8'(commit_value[7:0] - start_tag + 8'd16) >= 8'(count + 40);
    end
    if (model_status[1] && !stale && (action == SR_STOP_QUICK || action == SR_STOP_MEDIUM || action == SR_FLICKER))
      action = SR_STOP_LONG;
    case (action)
      SR_STOP_LONG, SR_FLUSH, SR_START_MID: point = urange(SR_AT_RANDOM, SR_AT_END);
      SR_STOP_QUICK: point = sr_class == SR_TIGHT ? (chance(50) ? SR_AT_GAP : SR_AT_END) : urange(SR_AT_RANDOM, SR_AT_END);
      SR_STOP_MEDIUM, SR_FLICKER: point = urange(SR_AT_RANDOM, SR_AT_END);
      default: point = SR_AT_END;
    endcase
    if ((point == SR_AT_GAP || action == SR_FLUSH_STOP) && count < 3) count = 3;
    point_index = urange(0, count - (point == SR_AT_GAP || action == SR_FLUSH_STOP ? 2 : 1));
    point_lane = urange(0, 7);

    // Layer mode by tag of the round's first event, where the model can
    // wait for the block to name the set
    old_eight = model_status[1] ? 1'b0 : tak_model_reg_read({20'h0, `TAK_R_ACT_MODE0})[`TAK_M0_EIGHT];
    new_eight = old_eight;
    if ((!model_status[1] || stale) && tak_model_instances() == 1 && restart != SR_BEHIND && action != SR_START_MID &&
        action != SR_STOP_QUICK &&
        action != SR_STOP_MEDIUM && action != SR_FLICKER && chance(35)) begin
      new_eight = chance(60);
      sr_commit(new_eight, start_tag);
      committed = 1;
    end
    eight_sure = !model_status[1] && old_eight && new_eight;
    six_sure = !model_status[1] && !old_eight && !new_eight;

    // Events
    sr_clear_round();
    for (int e = 0; e < count; e++) begin
      tak_event ev = sr_event(start_tag + 8'(e), tight_hits);
      if (!(committed && e == 0) && chance(sr_odd_percent)) sr_odd_word(ev, urange(0, 5), e == 0);
      sr_events.push_back(ev);
      pauses.push_back(sr_class == SR_TIGHT ? urange(2, 20) :
                       sr_class == SR_ZERO && chance(15) ? urange(100, 400) :
                       urange(0, sr_pause_limit - sr_duration(ev)));
    end
    if (point == SR_AT_GAP) pauses[point_index] = urange(60, 200);
    sr_last_tag = start_tag + 8'(count - 1);

    // A staggered event for the flush to cut with some layers in it and
    // others not yet begun
    if (action == SR_FLUSH_STOP) begin
      int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
      tak_event ev = sr_events[point_index];
      int step = urange(4, 12);
      if (sr_class == SR_MEDIUM && 7 * step > sr_pause_limit / 2) step = sr_pause_limit / 14;
      order.shuffle();
      foreach (order[k]) ev.start_gap[order[k]] = k * step;
      if (sr_class == SR_MEDIUM)
        while (sr_duration(ev) > sr_pause_limit) begin
          int longest = 0;
          for (int l = 1; l < 8; l++) if (ev.hits[l].size() > ev.hits[longest].size()) longest = l;
          void'(ev.hits[longest].pop_back());
        end
    end

    // Layers that skip events: with the timeout off they are ahead at the
    // next event, otherwise they are held until the block has cut them.
    // Rounds whose run set may fork the model, or that set run in the
    // traffic, skip no event with the timeout on.
    if (chance(35) && !(committed && count < 2)) begin
      int lane = urange(0, 7);
      int first = urange(committed ? 1 : 0, count - 1);
      int length = urange(1, sr_class == SR_ZERO ? 3 : 2);
      bit holdable = sr_class != SR_ZERO && fresh && (action == SR_PLAIN || action == SR_STOP_LONG || action == SR_FLUSH);
      if (first + length > count) length = count - first;
      if (lane >= 6 && !eight_sure && !six_sure) lane = urange(0, 5);
      if (sr_class == SR_ZERO || (lane >= 6 && six_sure)) begin
        for (int i = 0; i < length; i++) sr_events[first + i].skip[lane] = 1;
        sr_silent++;
      end else if (holdable) begin
        for (int i = 0; i < length; i++) begin
          sr_events[first + i].skip[lane] = 1;
          void'(tak_model_timeout_cancel(int'(sr_events[first + i].tag)));
          tak_model_timeout_after(lane, int'(sr_events[first + i].tag), 0);
        end
        sr_hold_lane.push_back(lane);
        sr_hold_first.push_back(sr_events[first].tag);
        sr_hold_count.push_back(length);
        sr_hold_done.push_back(0);
        sr_hold_slot.push_back(0);
        sr_holds++;
        for (int i = 0; i < length; i++)
          if (pauses[first + i] < sr_timeout + 80) pauses[first + i] = sr_timeout + 80;
      end
    end

    // Output stalls of the round
    track_ready_percent = chance(40) ? 100 : urange(40, 95);
    mon_ready_percent = chance(40) ? 100 : urange(40, 95);
    boundary_stall_percent = chance(30) ? urange(5, 30) : 0;
    boundary_stall_min = 10;
    boundary_stall_max = 300;

    sr_action_count[action]++;
    sr_point_count[point]++;
    sr_restart_count[restart]++;
    $display("cycle %0d: %s, timeout %0d, %0d events from %0d (%0s%0s), %0s at %0s (event %0d, layer %0d)%s%s", cycle, what,
             sr_timeout, count, start_tag, sr_restart_names[restart], flushed_first ? ", flushed first" : "",
             sr_action_names[action], sr_point_names[point], point_index, point_lane,
             committed ? $sformatf(", %0d layers by tag", new_eight ? 8 : 6) : "",
             sr_hold_lane.size() > 0 ? $sformatf(", layer %0d held after %0d skipped events", sr_hold_lane[0],
                                                  sr_hold_count[0]) : "");

    if (!tb_run && action != SR_START_MID) set_run(1);
    sr_logging = 1;
    sr_queue(cycle + 20, pauses);
    if (sr_hold_lane.size() > 0) begin
      sr_watchers++;
      fork
        sr_watch_hold();
      join_none
    end

    case (action)
      SR_STOP_LONG: begin
        sr_wait_point(point, point_index, point_lane, what);
        set_run(0);
        if (sr_class == SR_ZERO && !sr_no_cut_tail && chance(40) && tak_model_blocked() < 0 &&
            !tak_model_reg_read({20'h0, `TAK_R_STATUS})[1])
          sr_cut_tail();
      end
      SR_STOP_QUICK: begin
        sr_wait_point(point, point_index, point_lane, what);
        tak_model_fork_at_run(1);
        set_run(0);
        clear_slot = sr_slot_now();
        sr_set_again(urange(0, 4), clear_slot);
        tak_model_fork_at_run(0);
        if (point == SR_AT_END) sr_open_restart = 1;
      end
      SR_STOP_MEDIUM: begin
        sr_wait_point(point, point_index, point_lane, what);
        tak_model_fork_at_run(1);
        set_run(0);
        clear_slot = sr_slot_now();
        sr_set_again(urange(20, 600), clear_slot);
        tak_model_fork_at_run(0);
        if (point == SR_AT_END) sr_open_restart = 1;
      end
      SR_FLICKER: begin
        sr_wait_point(point, point_index, point_lane, what);
        tak_model_fork_at_run(1);
        repeat (urange(1, 2)) begin
          set_run(0);
          clear_slot = sr_slot_now();
          sr_set_again(urange(0, 3), clear_slot);
        end
        tak_model_fork_at_run(0);
      end
      SR_FLUSH: begin
        bit run_after = chance(75);
        sr_wait_point(point == SR_AT_END ? SR_AT_RANDOM : point, point_index, point_lane, what);
        sr_flush_traffic(run_after, 0, what);
      end
      SR_FLUSH_STOP: begin
        longint at = sr_slots[point_index] + longint'(urange(1, sr_duration(sr_events[point_index])));
        while (cycle < at) @(posedge clk);
        sr_flush_traffic(1, sr_class != SR_TIGHT, what);
        if (sr_events.size() > 0) begin
          sr_wait_point(chance(50) ? SR_AT_RANDOM : SR_AT_TLAST, urange(0, sr_events.size() - 1), urange(0, 7), what);
          set_run(0);
        end
      end
      SR_START_MID: begin
        tak_model_fork_at_run(1);
        sr_wait_point(point, point_index, point_lane, what);
        // A layer that the last stop left in push mode pushes its words of
        // the event while the others drop theirs
        if (sr_model_knows_tag()) sr_wait_between();
        set_run(1);
        tak_model_fork_at_run(0);
      end
      default: ;
    endcase

    sr_finish_traffic(what);
    while (sr_watchers > 0) @(posedge clk);
    clocks(20);
    sr_drain(what);
    check_counters(what);
    clocks(200);
    check_reg(`TAK_R_STATUS, 32'hFF00_FF02, {what, ": STATUS"});
    begin
      bit [255:0] word;
      sr_last_ended = find_end(sr_end_mark, sr_last_tag, word);
    end
    sr_logging = 0;
  endtask

  // ------------------------------------------------------------------
  // The test
  // ------------------------------------------------------------------
  task automatic test_stop_random(); /*verilator no_inline_task*/
    int rounds = 300;
    bit [31:0] status;
    void'($value$plusargs("rounds=%d", rounds));
    sr_trace = $test$plusargs("trace_words");
    void'($value$plusargs("odd_percent=%d", sr_odd_percent));
    sr_no_behind = $test$plusargs("no_behind");
    sr_no_cut_tail = $test$plusargs("no_cut_tail");
    max_cycles = 100000 + 30000 * rounds;
    random_tables();
    gen.noise_max = 6;
    gen.parity_error_permille = 0;
    gen.upstream_percent = 0;
    sr_timeout = sr_draw_timeout();
    bring_up(PATTERNS, mode0(7, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), sr_timeout);
    sr_last_tag = 8'(urange(0, 255));
    for (int l = 0; l < 8; l++)
      for (int t = 0; t < 256; t++) sr_tlast_id[l][t] = -1;

    for (int round = 0; round < rounds; round++) sr_round(round);

    // Clean end: a flush, so that no event still waits for a layer, then a few whole events
    if (tak_model_instances() == 1) sr_flush_idle("end");
    if (!tb_run) set_run(1);
    track_ready_percent = 100;
    mon_ready_percent = 100;
    boundary_stall_percent = 0;
    next_tag = sr_last_tag + 8'd1;
    random_events(3, 3, 0, 20);
    wait_sent();
    sr_drain("end");
    reg_read(`TAK_R_STATUS, status);

    begin
      string text = "stop_random: rounds by action";
      foreach (sr_action_count[a]) text = {text, $sformatf(" %0s %0d", sr_action_names[a], sr_action_count[a])};
      $display("%0s", text);
      text = "stop_random: stops and run sets";
      foreach (sr_point_count[p]) text = {text, $sformatf(" %0s %0d", sr_point_names[p], sr_point_count[p])};
      $display("%0s", text);
      text = "stop_random: rounds from the";
      foreach (sr_restart_count[r]) text = {text, $sformatf(" %0s %0d", sr_restart_names[r], sr_restart_count[r])};
      $display("%0s, with the timeout off %0d, tight %0d, long %0d", text, sr_class_count[SR_ZERO],
               sr_class_count[SR_TIGHT], sr_class_count[SR_MEDIUM]);
    end
    $display("stop_random: %0d layers skipping events with the timeout off, %0d held for cuts (%0d of them released without a cut), %0d tails never sent",
             sr_silent, sr_holds, sr_fallbacks, sr_cut_tails);
    $display("stop_random: %0d words 1 to 4 tags ahead, %0d words 5 to 127 ahead, %0d flushes, %0d commits, %0d run sets open to both outcomes, %0d forks",
             sr_odd_near, sr_odd_far, sr_flushes, sr_commits, sr_quick_sets, model_forks);
    $display("stop_random: end-event words with TAG_AHEAD %0d, TAG_BAD %0d, TAG_BEHIND %0d, TIMEOUT %0d, JOIN_DROP %0d, FLUSHED %0d",
             flag_ends[`TAK_F_TAG_AHEAD], flag_ends[`TAK_F_TAG_BAD], flag_ends[`TAK_F_TAG_BEHIND],
             flag_ends[`TAK_F_TIMEOUT], flag_ends[`TAK_F_JOIN_DROP], flag_ends[`TAK_F_FLUSHED]);
  endtask

  function automatic bit stoprand_test(string name);
    return name == "stop_random";
  endfunction
