// Road chaining runs of tb_tak_top, with the upstream chip played by the testbench

  localparam int UP_CHIP = 1;
  localparam int LOCAL_CHIP = 2;
  localparam bit [31:0] CHAIN_MERGE = 32'h0000_0100 | LOCAL_CHIP;
  localparam bit [31:0] CHAIN_STICKY = 32'h01F0_0000;
  localparam int CHAIN_COUNTER_FIRST = `TAK_C_CHAIN_DROPPED;

  // ------------------------------------------------------------------
  // Expected merge of a tag, from the words the testbench sent: the
  // upstream packets its merged frame carries, its chain faults and the
  // bits of a good upstream end word (flushed, error, chain error)
  // ------------------------------------------------------------------
  bit        plan_valid[256];
  bit [31:0] plan_words[256][$];
  bit [4:0]  plan_faults[256];
  bit [2:0]  plan_bits[256];
  int        plan_made = 0;
  int        plan_checked = 0;
  bit        plan_exact_bits = 1;

  bit [31:0] merged_words[$];
  longint    mon_end_cycle[256];
  longint    track_end_cycle[256];
  longint    local_end_cycle[256];
  longint    merged_up_roads = 0;
  int        merged_faults[`TAK_CHAIN_FAULTS];
  longint    chain_stalls = 0;
  bit        count_chain_stalls = 0;

  function automatic void plan_open(bit [7:0] tag, bit [4:0] faults = 0, bit [2:0] bits = 0);
    if (plan_valid[tag]) sb.error($sformatf("cycle %0d: merge of tag %0d planned twice", cycle, tag));
    plan_valid[tag] = 1;
    plan_words[tag].delete();
    plan_faults[tag] = faults;
    plan_bits[tag] = bits;
    plan_made++;
  endfunction

  function automatic void plan_fault(bit [7:0] tag, int fault);
    plan_faults[tag][fault] = 1'b1;
  endfunction

  function automatic string word_list(bit [31:0] words[$]);
    string text = "";
    foreach (words[i]) begin
      if (i == 16) return {text, $sformatf(" and %0d more", words.size() - 16)};
      text = {text, $sformatf(" %08x", words[i])};
    end
    return words.size() == 0 ? " none" : text;
  endfunction

  // Road words name their chip, and a bitmap word goes with the road word before it
  function automatic void plan_check(bit [7:0] tag, bit [31:0] end_word);
    bit [31:0] upstream[$];
    int local_roads = 0;
    int up_roads = 0;
    bit from_up = 0;
    int expected_count;
    bit [4:0] faults = end_word[`TAK_ME_FAULTS];
    bit same = 1;
    plan_valid[tag] = 0;
    plan_checked++;
    foreach (merged_words[i]) begin
      bit [31:0] word = merged_words[i];
      if (word[31:30] == 2'd0) begin
        from_up = word[`TAK_MR_CHIP] == UP_CHIP;
        if (from_up) up_roads++;
        else local_roads++;
      end
      if (from_up) upstream.push_back(word);
    end
    if (upstream.size() != plan_words[tag].size()) same = 0;
    else foreach (upstream[i]) if (upstream[i] != plan_words[tag][i]) same = 0;
    if (!same)
      sb.error($sformatf("cycle %0d: merged frame of tag %0d carries the upstream words%s, expected%s", cycle, tag,
                         word_list(upstream), word_list(plan_words[tag])));
    if (faults != plan_faults[tag] || end_word[`TAK_ME_CHAIN_ERROR] != (plan_bits[tag][0] || plan_faults[tag] != 0))
      sb.error($sformatf("cycle %0d: merged end-event word of tag %0d has chain faults %05b and chain error %0d, expected %05b and %0d",
                         cycle, tag, faults, end_word[`TAK_ME_CHAIN_ERROR], plan_faults[tag],
                         plan_bits[tag][0] || plan_faults[tag] != 0));
    if (plan_exact_bits && (end_word[`TAK_ME_FLUSHED] != plan_bits[tag][2] || end_word[`TAK_ME_ERROR] != plan_bits[tag][1]))
      sb.error($sformatf("cycle %0d: merged end-event word of tag %0d has flushed %0d and error %0d, expected %0d and %0d",
                         cycle, tag, end_word[`TAK_ME_FLUSHED], end_word[`TAK_ME_ERROR], plan_bits[tag][2],
                         plan_bits[tag][1]));
    expected_count = local_roads + up_roads > 'h1FFF ? 'h1FFF : local_roads + up_roads;
    if (int'(end_word[`TAK_ME_ROADS]) != expected_count)
      sb.error($sformatf("cycle %0d: merged end-event word of tag %0d counts %0d roads, the frame has %0d local and %0d upstream",
                         cycle, tag, end_word[`TAK_ME_ROADS], local_roads, up_roads));
  endfunction

  // Merged frames, m_track end-event words and local end-event words as they reach tak_chain
  always @(posedge clk) begin
    bit [7:0] tag;
    if (!rst_n) merged_words.delete();
    else begin
      if (m_mon_tvalid && mon_ready) begin
        if (m_mon_tdata[31:30] == 2'd0 && m_mon_tdata[`TAK_MR_CHIP] == UP_CHIP) merged_up_roads++;
        if (!m_mon_tlast) merged_words.push_back(m_mon_tdata);
        else begin
          tag = m_mon_tdata[7:0];
          mon_end_cycle[tag] = cycle;
          for (int c = 0; c < `TAK_CHAIN_FAULTS; c++) if (m_mon_tdata[24 + c]) merged_faults[c]++;
          if (plan_valid[tag]) plan_check(tag, m_mon_tdata);
          merged_words.delete();
        end
      end
      if (m_track_tvalid && track_ready && m_track_tlast && m_track_tdata[255])
        track_end_cycle[m_track_tdata[`TAK_EE_TAG]] = cycle;
      if (count_chain_stalls && chain_valid && !s_chain_tready) chain_stalls++;
    end
  end

`ifndef TAK_GLS
  always @(posedge clk)
    if (rst_n && dut.u_chain.local_valid && dut.u_chain.local_ready && dut.u_chain.local_data[31:30] == 2'd2)
      local_end_cycle[dut.u_chain.local_data[7:0]] = cycle;
`endif

  // ------------------------------------------------------------------
  // Upstream frames
  // ------------------------------------------------------------------
  chain_beat_t frame_beats[$];
  int          frame_roads = 0;
  int          sent_beats = 0;

  function automatic void up_word(bit [31:0] word, bit last = 0);
    chain_beat_t beat;
    beat.data = word;
    beat.last = last;
    beat.gap = 0;
    beat.not_before = 0;
    frame_beats.push_back(beat);
  endfunction

  // A packet of the upstream chip, carried by the merged frame of tag forward unless forward is -1
  function automatic void up_packet(bit [7:0] tag, bit bitmap, int forward);
    bit [31:0] road = mon_road(urange(0, 4095), chance(20), tag, UP_CHIP, bitmap);
    up_word(road);
    frame_roads++;
    if (forward >= 0) plan_words[forward].push_back(road);
    if (bitmap) begin
      bit [31:0] word = mon_bitmap(8'(urange(1, 255)), tag);
      up_word(word);
      if (forward >= 0) plan_words[forward].push_back(word);
    end
  endfunction

  function automatic void up_packets(bit [7:0] tag, int count, int forward);
    repeat (count) up_packet(tag, chance(50), forward);
  endfunction

  // End word, counting the road words sent in the frame unless a count is given
  function automatic void up_end(bit [7:0] tag, int count = -1, bit flushed = 0, bit error = 0, bit chain_error = 0,
                                 bit [4:0] faults = 0);
    up_word(mon_end(tag, count < 0 ? frame_roads : count, flushed, error, chain_error, faults), 1);
    frame_roads = 0;
  endfunction

  // Whole frame of its own tag
  function automatic void up_frame(bit [7:0] tag, int packets, bit planned = 1);
    if (planned) plan_open(tag);
    up_packets(tag, packets, planned ? int'(tag) : -1);
    up_end(tag);
  endfunction

  // Random gaps after the first beat, which waits for not_before
  task automatic up_send(longint not_before = 0, int gap_percent = 20, int gap_max = 4);
    sent_beats = frame_beats.size();
    foreach (frame_beats[i]) begin
      chain_beat_t beat = frame_beats[i];
      beat.gap = chance(gap_percent) ? urange(1, gap_max) : 0;
      beat.not_before = i == 0 ? not_before : 0;
      chain_queue.push_back(beat);
    end
    frame_beats.delete();
  endtask

  // A beat accepted in exactly the given cycle, with s_chain_tready high then
  task automatic up_send_at(longint accept_cycle);
    if (frame_beats.size() != 1) $fatal(1, "TEST FAILED: up_send_at takes one beat, %0d built", frame_beats.size());
    frame_beats[0].gap = 0;
    frame_beats[0].not_before = accept_cycle - 1;
    chain_queue.push_back(frame_beats[0]);
    frame_beats.delete();
  endtask

  task automatic wait_up_sent();
    while (chain_queue.size() > 0 || chain_valid) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // The upstream chip in the model: chip 1, with the same tables and
  // mode, CHAIN = downstream with ID 1. It is fed every local event in
  // order, also those whose upstream frame the test builds itself, since a
  // skipped tag would give it a frame of its own for the missing event.
  // ------------------------------------------------------------------
  bit up_fed[256];

  function automatic void up_model_setup(bit [31:0] m0, bit [31:0] m1);
    load_beat_t beats[$];
    tak_model_chip(1);
    tak_model_resolve_external(0);
    tak_model_init(NUM_BANKS, BANK_PATTERNS);
    tables.pack_all(beats, PATTERNS);
    foreach (beats[i]) tak_model_load_beat(beats[i].data, int'(beats[i].last));
    tak_model_reg_write({20'h0, `TAK_R_CHAIN}, 32'h0200 | UP_CHIP);
    tak_model_reg_write({20'h0, `TAK_R_MODE0}, m0);
    tak_model_reg_write({20'h0, `TAK_R_MODE1}, m1);
    tak_model_reg_write({20'h0, `TAK_R_COMMIT}, 32'h0);
    tak_model_reg_write({20'h0, `TAK_R_CTRL}, 32'h1);
    tak_model_chip(0);
  endfunction

  function automatic void up_model_frame(tak_event ev, ref bit [31:0] words[$], ref bit lasts[$]);
    bit [255:0] track;
    int unsigned word;
    int last;
    if (up_fed[ev.tag]) $fatal(1, "TEST FAILED: event %0d fed twice to the upstream model chip", ev.tag);
    up_fed[ev.tag] = 1;
    tak_model_chip(1);
    for (int l = 0; l < 8; l++) begin
      foreach (ev.hits[l][h]) tak_model_hit(l, ev.hits[l][h], int'(ev.tag), 0);
      tak_model_hit(l, ev.end_word(l), int'(ev.tag), 1);
    end
    while (tak_model_track_avail() > 0) tak_model_track_pop(track, last);
    while (tak_model_mon_avail() > 0) begin
      tak_model_mon_pop(word, last);
      words.push_back(word);
      lasts.push_back(last != 0);
    end
    tak_model_chip(0);
  endfunction

  // The upstream chip's frame of an event as the model gives it, planned in full
  function automatic void up_model_beats(tak_event ev, bit planned = 1);
    bit [31:0] words[$];
    bit lasts[$];
    up_model_frame(ev, words, lasts);
    if (words.size() == 0 || !lasts[words.size() - 1] || words[words.size() - 1][7:0] != ev.tag ||
        lasts.sum() with (int'(item)) != 1)
      $fatal(1, "TEST FAILED: the upstream model chip gave %0d words for event %0d, not one frame of it",
             words.size(), ev.tag);
    if (planned) plan_open(ev.tag);
    foreach (words[i]) begin
      up_word(words[i], lasts[i]);
      if (planned && !lasts[i]) plan_words[ev.tag].push_back(words[i]);
    end
  endfunction

  // ------------------------------------------------------------------
  // Local events
  // ------------------------------------------------------------------
  function automatic tak_event chain_event(bit [7:0] tag);
    return gen.random_event(tag, urange(1, 3), 16'h0);
  endfunction

  task automatic local_send(tak_event ev, longint not_before = 0);
    if (!up_fed[ev.tag]) begin
      bit [31:0] words[$];
      bit lasts[$];
      up_model_frame(ev, words, lasts);
    end
    up_fed[ev.tag] = 0;
    mon_end_cycle[ev.tag] = -1;
    track_end_cycle[ev.tag] = -1;
    local_end_cycle[ev.tag] = -1;
    send_next(ev, not_before);
  endtask

  // One event on both sides, the upstream chip's frame from the model
  task automatic chain_clean(longint up_not_before = 0);
    tak_event ev = chain_event(next_tag);
    up_model_beats(ev);
    up_send(up_not_before);
    local_send(ev);
  endtask

  task automatic wait_mon_end(bit [7:0] tag, int limit = 40000);
    longint start = cycle;
    while (mon_end_cycle[tag] < 0) begin
      @(posedge clk);
      if (cycle > start + limit)
        $fatal(1, "TEST FAILED: no merged end-event word of tag %0d within %0d cycles", tag, limit);
    end
  endtask

  task automatic wait_track_end(bit [7:0] tag, int limit = 40000);
    longint start = cycle;
    while (track_end_cycle[tag] < 0) begin
      @(posedge clk);
      if (cycle > start + limit)
        $fatal(1, "TEST FAILED: no m_track end-event word of tag %0d within %0d cycles", tag, limit);
    end
  endtask

  task automatic chain_bring_up(bit [31:0] setting, int chain_timeout = `TAK_CHAIN_TIMEOUT_RESET, bit monitor = 1,
                                bit bitmap = 1);
    bit [31:0] m0 = mode0(6, 8'h0, 1, bitmap, 1, monitor, 16, 0);
    bit [31:0] m1 = mode1(16'h0, 256);
    random_tables();
    gen.noise_max = 4;
    gen.bad_module_percent = 0;
    gen.out_of_range_percent = 0;
    port_reset(8);
    expect_reg(`TAK_R_ID, `TAK_ID_VALUE, 32'hFFFF_FFFF, "ID");
    check_walk(reset_release_cycle, "chain_bring_up");
    load_tables(PATTERNS);
    reg_write(`TAK_R_TIMEOUT, 8000);
    reg_write(`TAK_R_CHAIN, setting);
    if (chain_timeout != `TAK_CHAIN_TIMEOUT_RESET) reg_write(`TAK_R_CHAIN_TIMEOUT, chain_timeout);
    commit(m0, m1, 0, 0);
    up_model_setup(m0, m1);
    set_run(1);
  endtask

  task automatic chain_join(int events = 3);
    repeat (events) chain_clean();
    wait_drained(50);
  endtask

  task automatic expect_chain_status(bit [31:0] expected, bit [31:0] mask, string when);
    check_reg(`TAK_R_CHAIN_STATUS, 32'hFFFF_FFFF, {"CHAIN_STATUS ", when});
    expect_reg(`TAK_R_CHAIN_STATUS, expected, mask, {"CHAIN_STATUS ", when});
  endtask

  // Every planned merge seen and every upstream beat taken
  task automatic chain_finish();
    wait_up_sent();
    wait_drained(200);
    foreach (plan_valid[t])
      if (plan_valid[t]) begin
        sb.error($sformatf("the merged end-event word of tag %0d was never seen (planned upstream words%s)", t,
                           word_list(plan_words[t])));
        plan_valid[t] = 0;
      end
    if (mon_frame_words.size() != 0) sb.error($sformatf("m_mon frame left open with %0d words", mon_frame_words.size()));
    $display("%s: %0d merges planned, %0d checked, %0d upstream words taken, %0d upstream roads forwarded, chain faults %0d %0d %0d %0d %0d",
             test_name, plan_made, plan_checked, chain_accepted, merged_up_roads, merged_faults[0], merged_faults[1],
             merged_faults[2], merged_faults[3], merged_faults[4]);
    if (plan_made == 0 && chain_accepted > 0) sb.error("no merge was planned, so none was checked");
  endtask

  // ------------------------------------------------------------------
  // Form faults (row 20). Each fault frame has four packets and is
  // corrupted after its first, so that the frame is named by a good packet.
  // ------------------------------------------------------------------
  function automatic bit [31:0] flip_bit(bit [31:0] word, int position);
    word[position] = ~word[position];
    return word;
  endfunction

  // A parity error on one word kind of packet 1 or 2. A bad road word orphans its bitmap word, and
  // a bad bitmap word takes its road word with it, so the packet is lost either way.
  task automatic parity_frame(string kind, int round);
    bit [7:0] tag = next_tag;
    int target = 1 + round % 2;
    bit bitmap;
    tak_event ev = chain_event(tag);
    plan_open(tag);
    for (int p = 0; p < 4; p++) begin
      bitmap = kind == "bitmap" || (kind == "follows" ? round < 2 : chance(50));
      if (p != target || kind == "end") up_packet(tag, bitmap, tag);
      else begin
        bit [31:0] road = mon_road(urange(0, 4095), 0, tag, UP_CHIP, bitmap);
        bit [31:0] word = mon_bitmap(8'(urange(1, 255)), tag);
        if (kind == "road") road = flip_bit(road, urange(0, 31));
        if (kind == "follows") road = flip_bit(road, `TAK_MR_BITMAP_FOLLOWS);
        if (kind == "bitmap") word = flip_bit(word, round < 2 ? `TAK_MON_PARITY : urange(0, 31));
        up_word(road);
        frame_roads++;
        if (bitmap) up_word(word);
      end
    end
    if (kind == "end") begin
      bit [31:0] word = mon_end(tag, frame_roads, 0, 1, round % 2, 0);
      up_word(flip_bit(word, round < 2 ? urange(0, 7) : urange(8, 31)), 1);
      frame_roads = 0;
      plan_fault(tag, `TAK_CF_FORM);
    end else begin
      up_end(tag);
      plan_fault(tag, `TAK_CF_FORM);
      plan_fault(tag, `TAK_CF_COUNT);
    end
    up_send();
    local_send(ev);
  endtask

  // Other form faults, one frame each: broken packets, an orphan bitmap word, bad kinds and a
  // bad end word
  task automatic form_frame(string fault);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    plan_open(tag);
    plan_fault(tag, `TAK_CF_FORM);
    if (fault != "end_alone") up_packets(tag, 1, tag);
    case (fault)
      // Road word with bitmap follows set, then a road word: both dropped, and the bitmap word
      // of the second packet is an orphan
      "broken_road": begin
        up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1));
        up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1));
        up_word(mon_bitmap(8'h3F, tag));
        frame_roads += 2;
        up_packets(tag, 2, tag);
        up_end(tag);
        plan_fault(tag, `TAK_CF_COUNT);
      end
      "broken_tag": begin
        up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1));
        up_word(mon_bitmap(8'h7F, tag + 8'd1));
        frame_roads++;
        up_packets(tag, 2, tag);
        up_end(tag);
        plan_fault(tag, `TAK_CF_COUNT);
      end
      // The end word after a road word with bitmap follows set still ends the frame
      "broken_end": begin
        up_packets(tag, 1, tag);
        up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1));
        frame_roads++;
        up_end(tag);
        plan_fault(tag, `TAK_CF_COUNT);
      end
      "orphan": begin
        up_word(mon_bitmap(8'hFF, tag));
        up_packets(tag, 2, tag);
        up_end(tag);
      end
      "kind3": begin
        up_word(mon_parity({2'd3, 30'(urange(0, 32'h3FFF_FFFF))}));
        up_packets(tag, 2, tag);
        up_end(tag);
      end
      "end_no_last": begin
        up_word(mon_end(tag, 1, 0, 0, 0, 0));
        up_packets(tag, 2, tag);
        up_end(tag);
      end
      // A bad end word in a frame without a packet has no tag, and ends the upstream side of the
      // event being merged
      "end_alone": begin
        up_word(flip_bit(mon_end(tag, 0, 0, 0, 0, 0), urange(0, 20)), 1);
        frame_roads = 0;
      end
      // A good road word with tlast is a bad end word, so its fields are not used
      "last_on_road": begin
        up_packets(tag, 2, tag);
        up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 0), 1);
        frame_roads = 0;
      end
      default: $fatal(1, "TEST FAILED: unknown form fault %s", fault);
    endcase
    up_send();
    local_send(ev);
  endtask

  task automatic test_chain_parity(string kind); /*verilator no_inline_task*/
    string extra[$];
    max_cycles = 300000;
    case (kind)
      "road": extra = '{"broken_road"};
      "bitmap": extra = '{"orphan", "broken_tag"};
      "end": extra = '{"broken_end", "end_no_last", "last_on_road", "end_alone"};
      default: extra = '{"kind3"};
    endcase
    chain_bring_up(CHAIN_MERGE);
    chain_join();
    for (int round = 0; round < 4; round++) begin
      parity_frame(kind, round);
      chain_clean();
    end
    foreach (extra[i]) begin
      form_frame(extra[i]);
      chain_clean();
    end
    chain_finish();
    expect_reg(`TAK_R_STICKY, 32'h1 << `TAK_F_CHAIN_LSB, 32'h1 << `TAK_F_CHAIN_LSB, "STICKY CHAIN_FORM");
  endtask

  // ------------------------------------------------------------------
  // Tag faults (row 16): behind, missing, repeated and cut upstream
  // events. The merged frames are compared word by word with the plan,
  // so no upstream word may leak into another event.
  // ------------------------------------------------------------------
  task automatic restart_run();
    wait_up_sent();
    wait_drained(50);
    set_run_quiet(0);
    set_run_quiet(1);
  endtask

  // Each round starts with nothing at the merge, so a frame sent ahead of its event waits there
  // for the local event named in the plan
  task automatic tag_behind(int round);
    bit [7:0] tag = next_tag;
    bit [7:0] behind = tag - 8'(urange(1, 20));
    tak_event ev = chain_event(tag);
    bit late = round == 2;
    bit joining = round == 3;
    if (joining) restart_run();
    if (late) begin
      local_send(ev);
      wait_track_end(tag);
      clocks(100);
    end
    up_packets(behind, urange(1, 3), -1);
    if (round == 1) frame_roads = 0;
    else up_end(behind);
    up_frame(tag, urange(0, 3));
    if (!joining) plan_fault(tag, `TAK_CF_TAG);
    up_send();
    if (!late) local_send(ev);
  endtask

  task automatic tag_missing(int round);
    bit [7:0] tag = next_tag;
    bit joining = round == 3;
    int missing = round == 2 ? 2 : 1;
    if (joining) restart_run();
    for (int k = 0; k < missing; k++) begin
      plan_open(tag + 8'(k), joining ? 5'h0 : 5'h1 << `TAK_CF_TAG);
      local_send(chain_event(tag + 8'(k)));
    end
    if (round == 1) begin
      plan_open(tag + 8'(missing));
      up_end(tag + 8'(missing), 0);
    end else up_frame(tag + 8'(missing), urange(1, 3));
    up_send();
    local_send(chain_event(tag + 8'(missing)));
  endtask

  // A repeated frame is behind once its event has been merged, so it is dropped in the next
  // event: right after the frame, after the merged end-event word, or its first packet only,
  // which the next frame cuts. Repeated across a run set, the merge is joining and flags nothing.
  task automatic tag_repeated(int round);
    bit [7:0] tag = next_tag;
    chain_beat_t copy[$];
    tak_event ev;
    if (round == 3) begin
      restart_run();
      up_frame(tag - 8'd1, 2, 0);
      up_send();
      chain_clean();
      return;
    end
    ev = chain_event(tag);
    up_model_beats(ev);
    copy = frame_beats;
    up_send();
    local_send(ev);
    if (round == 1) wait_mon_end(tag);
    if (round == 2) begin
      up_packet(tag, 1, -1);
      frame_roads = 0;
    end else frame_beats = copy;
    up_send();
    ev = chain_event(tag + 8'd1);
    up_model_beats(ev);
    plan_fault(ev.tag, `TAK_CF_TAG);
    up_send();
    local_send(ev);
  endtask

  // A frame cut by a packet of another tag without tlast, as after an upstream port reset mid-frame
  task automatic tag_cut(int round);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    plan_open(tag, 5'h1 << `TAK_CF_TAG);
    up_packets(tag, urange(1, 3), tag);
    frame_roads = 0;
    up_send();
    local_send(ev);
    case (round)
      0: up_frame(tag + 8'd1, urange(1, 3));
      // A good end word of another tag ends the frame without its fields, so the next event
      // finds its frame missing when the following frame arrives
      1: begin
        plan_open(tag + 8'd1, 5'h1 << `TAK_CF_TAG);
        up_end(tag + 8'd1, 0);
      end
      // The next frame comes after both local events have ended
      2: begin
        ev = chain_event(tag + 8'd1);
        local_send(ev);
        wait_track_end(ev.tag);
        clocks(100);
        up_frame(ev.tag, urange(1, 3));
        up_send();
        return;
      end
      // The upstream chip was held in reset over one event
      default: begin
        plan_open(tag + 8'd1, 5'h1 << `TAK_CF_TAG);
        local_send(chain_event(tag + 8'd1));
        up_frame(tag + 8'd2, urange(1, 3));
        up_send();
        local_send(chain_event(tag + 8'd2));
        return;
      end
    endcase
    up_send();
    local_send(chain_event(tag + 8'd1));
  endtask

  task automatic test_chain_tag(string kind); /*verilator no_inline_task*/
    max_cycles = 400000;
    chain_bring_up(CHAIN_MERGE);
    chain_join();
    for (int round = 0; round < 4; round++) begin
      case (kind)
        "behind": tag_behind(round);
        "missing": tag_missing(round);
        "repeated": tag_repeated(round);
        default: tag_cut(round);
      endcase
      chain_clean();
      chain_clean();
      wait_drained(50);
    end
    chain_finish();
    expect_chain_status(32'h2_0000 | CHAIN_MERGE, 32'h7_03FF, "after the tag faults");
  endtask

  // ------------------------------------------------------------------
  // Count check
  // ------------------------------------------------------------------
  task automatic count_frame(int round);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    int packets = urange(1, 4);
    plan_open(tag);
    up_packets(tag, packets, tag);
    case (round)
      0: begin
        up_end(tag, packets + urange(1, 3));
        plan_fault(tag, `TAK_CF_COUNT);
      end
      1: up_end(tag, 'h1FFF);
      2: begin
        up_end(tag, -1, 1);
        plan_bits[tag] = 3'b100;
      end
      3: begin
        up_end(tag, packets - 1, 1);
        plan_bits[tag] = 3'b100;
        plan_fault(tag, `TAK_CF_COUNT);
      end
      4: begin
        up_end(tag, -1, 0, 1, 1, 5'b00101);
        plan_bits[tag] = 3'b011;
      end
      default: begin
        up_end(tag, 0);
        plan_fault(tag, `TAK_CF_COUNT);
      end
    endcase
    up_send();
    local_send(ev);
  endtask

  // Upstream frame of more than 8,191 road words, with a saturated count that is not checked
  task automatic count_saturated();
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    plan_open(tag);
    repeat (8200) up_packet(tag, 0, tag);
    up_end(tag, 'h1FFF);
    up_send(0, 0, 0);
    local_send(ev);
  endtask

  task automatic test_chain_count(); /*verilator no_inline_task*/
    max_cycles = 300000;
    chain_bring_up(CHAIN_MERGE);
    chain_join();
    for (int round = 0; round < 6; round++) begin
      count_frame(round);
      chain_clean();
    end
    count_saturated();
    chain_clean();
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Timeout, the lost upstream and the rejoin; a late upstream under a
  // larger timeout and with the timeout disabled
  // ------------------------------------------------------------------
  // Cycles from the local end-event word reaching tak_chain to the merged end-event word. The
  // timeout counts from the cycle that word reaches the merge, which is that cycle or later.
  function automatic void expect_close(bit [7:0] tag, int low, int high, string what);
    longint delay = mon_end_cycle[tag] - local_end_cycle[tag];
    if (local_end_cycle[tag] < 0 || delay < low || delay > high)
      sb.error($sformatf("event %0d %s: its merged end-event word left %0d cycles after its local one reached tak_chain, expected %0d to %0d",
                         tag, what, delay, low, high));
  endfunction

  task automatic test_chain_timeout_lost(); /*verilator no_inline_task*/
    bit [7:0] tag;
    tak_event ev;
    max_cycles = 400000;
    chain_bring_up(CHAIN_MERGE, 300);
    chain_join();

    // No frame: the timeout, then two events closed at once
    tag = next_tag;
    plan_open(tag, 5'h1 << `TAK_CF_TIMEOUT);
    local_send(chain_event(tag));
    wait_mon_end(tag);
    expect_chain_status(32'h1_0000, 32'h1_0000, "after the timeout");
    for (int k = 1; k <= 2; k++) begin
      plan_open(tag + 8'(k), 5'h1 << `TAK_CF_LOST);
      local_send(chain_event(tag + 8'(k)));
    end
    wait_drained(50);
`ifndef TAK_GLS
    expect_close(tag, 300 - 1, 300 + 40, "closed by the timeout");
    expect_close(tag + 8'd1, 0, 40, "closed at once while lost");
    expect_close(tag + 8'd2, 0, 40, "closed at once while lost");
`endif

    // Late frames of the closed events are behind and dropped without CHAIN_TAG, and the frame of
    // the next event rejoins
    up_frame(tag, 2, 0);
    up_frame(tag + 8'd1, 1, 0);
    ev = chain_event(tag + 8'd3);
    up_model_beats(ev);
    up_send();
    wait_up_sent();
    clocks(50);
    local_send(ev);
    wait_drained(50);
    expect_chain_status(32'h2_0000, 32'h3_0000, "after the rejoin");
    chain_clean();

    // A frame that stops: its packets are merged and the timeout closes it. The rest arrives late,
    // and is dropped as behind. An item ahead of the next event while the upstream is lost closes
    // that event with CHAIN_LOST, and its own event merges as usual.
    tag = next_tag;
    ev = chain_event(tag);
    plan_open(tag, 5'h1 << `TAK_CF_TIMEOUT);
    up_packets(tag, 2, tag);
    up_send();
    local_send(ev);
    wait_mon_end(tag);
    up_packets(tag, 2, -1);
    up_end(tag);
    up_frame(tag + 8'd2, 2);
    up_send();
    wait_up_sent();
    clocks(50);
    plan_open(tag + 8'd1, 5'h1 << `TAK_CF_LOST);
    local_send(chain_event(tag + 8'd1));
    local_send(chain_event(tag + 8'd2));
    chain_clean();
    wait_drained(50);
    expect_chain_status(32'h2_0000, 32'h3_0000, "after an item ahead while lost");

    // Late by hundreds of cycles under a larger timeout, then with the timeout disabled
    reg_write(`TAK_R_CHAIN_TIMEOUT, 4000);
    for (int k = 0; k < 2; k++) begin
      tag = next_tag;
      ev = chain_event(tag);
      up_model_beats(ev);
      local_send(ev);
      wait_track_end(tag);
      clocks(k == 0 ? 600 : 5000);
      if (mon_end_cycle[tag] >= 0) sb.error($sformatf("event %0d merged before its late upstream frame", tag));
      up_send();
      wait_mon_end(tag, 10000);
      if (k == 0) reg_write(`TAK_R_CHAIN_TIMEOUT, 0);
      chain_clean();
    end
    wait_drained(50);
    expect_chain_status(32'h2_0000, 32'h3_0000, "after the late frames");
    check_reg(`TAK_R_CHAIN_TIMEOUT, 32'hFFFF_FFFF, "CHAIN_TIMEOUT");
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Spy (row 24): a parity fault on s_chain freezes the spy on the merged
  // end-event word, and taps 10 and 8 hold the words of the failing event
  // ------------------------------------------------------------------
  task automatic test_chain_spy(); /*verilator no_inline_task*/
    bit [7:0] tag;
    int frame_words;
    max_cycles = 3000000;
    chain_bring_up(CHAIN_MERGE);
    set_freeze_mask(32'h1 << `TAK_F_CHAIN_LSB);
    chain_join(6);
    tag = next_tag;
    parity_frame("road", 0);
    frame_words = sent_beats;
    for (int k = 0; k < 4; k++) chain_clean();
    wait_up_sent();
    wait_drained(50);
    wait_spy_frozen();
    if (!freeze_seen || freeze_tap != 8 || freeze_tag != tag)
      sb.error($sformatf("the spy was to freeze on the merged end-event word of tag %0d", tag));
    spy_check_all();
    spy_check_failing(CHAIN_TAP, frame_words);
    spy_check_failing(8, -1);
    reg_write(`TAK_R_SPY_CTRL, CHAIN_TAP);
    expect_reg(`TAK_R_SPY_STATUS, {16'h0, tag, 8'h01}, 32'h0000_FF07, "SPY_STATUS of tap 10");
    for (int k = 0; k < 3; k++) chain_clean();
    wait_drained(50);
    spy_check_unchanged("after more upstream frames");
    clear_status();
    spy_release();
    chain_clean();
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Flush (row 21), between frames and with an upstream frame open
  // ------------------------------------------------------------------
  // s_chain_tready must be low from the cycle the flush takes effect while STATUS[2] reads busy
  task automatic flush_checking_tready();
    longint start;
    longint busy_until = -1;
    longint ready_cycles[$];
    bit polling = 1;
    int high = 0;
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    reg_write(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, tb_run});
    start = response_cycle;
    fork
      deliver_tails();
      begin
        bit [31:0] status;
        do begin
          int id = axi_submit(0, `TAK_R_STATUS, 0);
          axi_wait(id);
          status = axi_result[id];
          if (status[2]) busy_until = axi_accept_cycle[id];
        end while (status[2]);
        polling = 0;
      end
      while (polling) begin
        if (s_chain_tready) ready_cycles.push_back(cycle);
        @(posedge clk);
      end
    join
    foreach (ready_cycles[i]) if (ready_cycles[i] >= start && ready_cycles[i] <= busy_until) high++;
    if (high > 0)
      sb.error($sformatf("s_chain tready high in %0d cycles of the flush, which took effect at cycle %0d and read busy until %0d",
                         high, start, busy_until));
  endtask

  task automatic test_chain_flush(); /*verilator no_inline_task*/
    bit [31:0] dropped_before;
    bit [31:0] dropped_after;
    bit [7:0] tag;
    tak_event ev;
    int rest;
    max_cycles = 400000;
    plan_exact_bits = 0;
    chain_bring_up(CHAIN_MERGE);
    chain_join();

    // Between frames
    flush_checking_tready();
    expect_chain_status(CHAIN_MERGE, 32'h7_03FF, "after a flush between frames");
    chain_join();
    expect_chain_status(32'h2_0000 | CHAIN_MERGE, 32'h7_03FF, "after the join");

    // Mid-frame, twice: the rest of the open upstream frame comes after the flush, once at
    // once and once after the next local event has begun
    for (int round = 0; round < 2; round++) begin
      tag = next_tag;
      ev = chain_event(tag);
      up_packets(tag, 2, -1);
      up_send();
      local_send(ev);
      wait_up_sent();
      while (mon_open_words == 0 && mon_end_cycle[tag] < 0) @(posedge clk);
      expect_chain_status(32'h4_0000, 32'h4_0000, "with an upstream frame open");
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_before);
      flush_checking_tready();
      up_packets(tag, 2, -1);
      up_end(tag);
      rest = frame_beats.size();
      ev = chain_event(next_tag);
      if (round == 0) begin
        up_send();
        up_model_beats(ev);
        up_send();
        local_send(ev);
      end else begin
        up_model_beats(ev);
        local_send(ev);
        clocks(100);
        up_send();
      end
      chain_clean();
      wait_drained(50);
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_after);
      if (dropped_after - dropped_before != rest)
        sb.error($sformatf("CHAIN_DROPPED rose by %0d over the flush, %0d words of the open frame came after it",
                           dropped_after - dropped_before, rest));
      expect_chain_status(32'h2_0000, 32'h7_0000, "after the open frame ended");
    end
    expect_reg(`TAK_R_STICKY, 32'h0, CHAIN_STICKY, "STICKY chain flags after the flushes");
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Stopped chip (row 25) and a chip whose upstream enable is clear:
  // s_chain words are taken without a stall, dropped and counted
  // ------------------------------------------------------------------
  task automatic idle_frames(int frames, output int words);
    words = 0;
    for (int f = 0; f < frames; f++) begin
      bit [7:0] tag = 8'(urange(0, 255));
      up_packets(tag, urange(0, 4), -1);
      if (chance(20)) up_word(flip_bit(mon_road(1, 0, tag, UP_CHIP, 0), 3));
      up_end(tag);
    end
    words = frame_beats.size();
    up_send(0, 10, 3);
  endtask

  task automatic expect_idle_drops(bit [31:0] previous, int words, string when);
    bit [31:0] value;
    reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS), value);
    if (value - previous != words)
      sb.error($sformatf("CHAIN_IDLE_DROPS rose by %0d %s, %0d words were taken", value - previous, when, words));
  endtask

  task automatic test_chain_stopped(); /*verilator no_inline_task*/
    bit [31:0] idle_before;
    bit [31:0] dropped_before;
    bit [31:0] dropped_after;
    bit [7:0] tag;
    tak_event ev;
    int words;
    int queued;
    max_cycles = 400000;
    chain_bring_up(CHAIN_MERGE);
    chain_join();

    // Run clear with a frame of the next event queued: those words are dropped by the merge
    tag = next_tag;
    ev = chain_event(tag);
    up_model_beats(ev);
    up_send();
    up_frame(tag + 8'd1, 3, 0);
    queued = frame_beats.size();
    up_send();
    local_send(ev);
    wait_up_sent();
    reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_before);
    set_run_quiet(0);
    wait_drained(50);
    wait_status_idle();
    clocks(50);
    reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_after);
    if (dropped_after - dropped_before != queued)
      sb.error($sformatf("CHAIN_DROPPED rose by %0d when the upstream side went idle with %0d words queued",
                         dropped_after - dropped_before, queued));

    // Stopped: every word taken at once and counted
    reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS), idle_before);
    count_chain_stalls = 1;
    chain_stalls = 0;
    idle_frames(6, words);
    wait_up_sent();
    clocks(4);
    count_chain_stalls = 0;
    if (chain_stalls != 0) sb.error($sformatf("s_chain stalled %0d cycles while the chip was stopped", chain_stalls));
    expect_idle_drops(idle_before, words, "while stopped");
    expect_reg(`TAK_R_STICKY, 32'h0, CHAIN_STICKY, "STICKY chain flags while stopped");

    // Restart: the merge joins again
    set_run_quiet(1);
    chain_join();

    // Upstream enable clear in the active setting, with the downstream bit and without it. Words
    // that come while a local event is in the datapath but not yet at the merge are queued, and
    // dropped by the merge once it is, so the two counts are judged together.
    for (int round = 0; round < 2; round++) begin
      bit [31:0] setting = round == 0 ? 32'h0207 : 32'h0007;
      bit [31:0] idle_after;
      wait_drained(50);
      set_run_quiet(0);
      reg_write(`TAK_R_CHAIN, setting);
      set_run_quiet(1);
      expect_chain_status(setting, 32'h3FF, "after a run set");
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS), idle_before);
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_before);
      count_chain_stalls = 1;
      chain_stalls = 0;
      idle_frames(8, words);
      repeat (4) local_send(chain_event(next_tag));
      wait_up_sent();
      wait_drained(50);
      count_chain_stalls = 0;
      if (chain_stalls != 0)
        sb.error($sformatf("s_chain stalled %0d cycles with the upstream enable clear", chain_stalls));
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS), idle_after);
      reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_DROPPED), dropped_after);
      if ((idle_after - idle_before) + (dropped_after - dropped_before) != words)
        sb.error($sformatf("CHAIN_IDLE_DROPS rose by %0d and CHAIN_DROPPED by %0d with the upstream enable clear, %0d words were taken",
                           idle_after - idle_before, dropped_after - dropped_before, words));
    end
    wait_drained(50);
    set_run_quiet(0);
    reg_write(`TAK_R_CHAIN, CHAIN_MERGE);
    set_run_quiet(1);
    chain_join();
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Port reset in mid-merge, with an s_chain word and a register access in
  // the first cycle after the reset
  // ------------------------------------------------------------------
  task automatic test_chain_reset(); /*verilator no_inline_task*/
    bit [7:0] tag;
    tak_event ev;
    max_cycles = 400000 + 60 * PATTERNS * 3;
    check_reset_ports = 1;
    plan_exact_bits = 0;
    chain_bring_up(CHAIN_MERGE);
    chain_join();
    for (int round = 0; round < 2; round++) begin
      chain_beat_t rest[$];
      longint release_cycle;
      longint taken_before;
      longint read_cycle;
      bit first_last;
      int id;

      // A local event at the merge, part of its upstream frame taken
      tag = next_tag;
      ev = chain_event(tag);
      up_packets(tag, 4, -1);
      up_end(tag);
      taken_before = chain_accepted;
      up_send(0, 30, 6);
      local_send(ev);
      while (chain_accepted < taken_before + 3 || (mon_open_words == 0 && mon_end_cycle[tag] < 0)) @(posedge clk);
      if (round == 1) mon_hold = 1;

      // The reset, with one upstream word presented through it and a write and a read waiting
      reset_request = urange(3, 12);
      while (reset_left == 0) @(posedge clk);
      @(negedge clk);
      @(negedge clk);
      mon_hold = 0;
      rest = chain_queue;
      chain_queue.delete();
      if (!chain_valid) begin
        chain_beat_t beat;
        if (rest.size() > 0) beat = rest.pop_front();
        else beat = '{data: mon_road(7, 0, tag, UP_CHIP, 0), last: 0, gap: 0, not_before: 0};
        chain_queue.push_back(beat);
      end
      foreach (hit_queue[l]) hit_queue[l].delete();
      id = axi_submit_pair(`TAK_R_CHAIN_TIMEOUT, 32'd1234, 12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS));
      taken_before = chain_accepted;
      while (reset_left != 0) @(posedge clk);
      @(negedge clk);
      while (cycle <= reset_release_cycle) @(negedge clk);
      release_cycle = reset_release_cycle;
      first_last = chain_last;

      // s_chain takes the word at the first edge with rst_n high
      if (chain_accepted != taken_before + 1 || chain_accept_cycle != release_cycle)
        sb.error($sformatf("s_chain took %0d words at the end of the reset, the last at cycle %0d, the reset ended at %0d",
                           chain_accepted - taken_before, chain_accept_cycle, release_cycle));
      axi_wait(id);
      read_cycle = axi_read_accept_cycle[id];
      $display("reset ended at cycle %0d: write taken %0d cycles later, read %0d cycles later, reads %0d", release_cycle,
               axi_accept_cycle[id] - release_cycle, read_cycle - release_cycle, axi_result[id]);
      if ((read_cycle <= release_cycle && axi_result[id] != 0) || (read_cycle >= release_cycle + 3 && axi_result[id] != 1))
        sb.error($sformatf("CHAIN_IDLE_DROPS read at cycle %0d gives %0d, the word was taken at cycle %0d", read_cycle,
                           axi_result[id], release_cycle));
      expect_reg(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_IDLE_DROPS), 32'h1, 32'hFFFF_FFFF,
                 "CHAIN_IDLE_DROPS after the word of the first cycle");
      expect_reg(`TAK_R_CHAIN, 32'h0, 32'hFFFF_FFFF, "CHAIN after the reset");
      expect_reg(`TAK_R_CHAIN_TIMEOUT, 32'd1234, 32'hFFFF_FFFF, "CHAIN_TIMEOUT written in the first cycle");
      expect_chain_status(first_last ? 32'h0 : 32'h4_0000, 32'h7_03FF, "after the reset and the word of the first cycle");
      expect_reg(`TAK_R_CHAIN_LEVEL, 32'h0, 32'hFFFF_FFFF, "CHAIN_LEVEL after the reset");

      // The rest of the cut frame while stopped, then the tables again and a fresh start
      chain_queue = rest;
      wait_up_sent();
      close_lanes();
      wait_axi_idle();
      check_registers("after the reset");
      check_reg(`TAK_R_CHAIN_STATUS, 32'hFFFF_FFFF, "CHAIN_STATUS after the reset");
      load_tables(PATTERNS);
      reg_write(`TAK_R_CHAIN, CHAIN_MERGE);
      reg_write(`TAK_R_CHAIN_TIMEOUT, `TAK_CHAIN_TIMEOUT_RESET);
      commit(mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 0, 0);
      set_run_quiet(1);
      chain_join();
      expect_chain_status(32'h2_0000 | CHAIN_MERGE, 32'h7_03FF, "after the restart");
    end
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Chain registers, sticky flags, interrupt and counters
  // ------------------------------------------------------------------
  task automatic fault_event(int fault);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    case (fault)
      `TAK_CF_FORM: begin
        plan_open(tag, 5'h1 << `TAK_CF_FORM);
        up_packets(tag, 1, tag);
        up_word(mon_bitmap(8'h01, tag));
        up_end(tag);
      end
      `TAK_CF_TAG: begin
        plan_open(tag, 5'h1 << `TAK_CF_TAG);
        up_packets(tag - 8'd2, 1, -1);
        up_end(tag - 8'd2);
        up_packets(tag, 1, tag);
        up_end(tag);
      end
      `TAK_CF_COUNT: begin
        plan_open(tag, 5'h1 << `TAK_CF_COUNT);
        up_packets(tag, 2, tag);
        up_end(tag, 5);
      end
      default: ;
    endcase
    up_send();
    local_send(ev);
  endtask

  // Timeout, lost and the rejoin, under a short timeout
  task automatic timeout_lost_events();
    bit [7:0] tag = next_tag;
    tak_event ev;
    reg_write(`TAK_R_CHAIN_TIMEOUT, 200);
    plan_open(tag, 5'h1 << `TAK_CF_TIMEOUT);
    local_send(chain_event(tag));
    plan_open(tag + 8'd1, 5'h1 << `TAK_CF_LOST);
    local_send(chain_event(tag + 8'd1));
    wait_drained(50);
    ev = chain_event(next_tag);
    up_model_beats(ev);
    up_send();
    wait_up_sent();
    clocks(50);
    local_send(ev);
    wait_drained(50);
    reg_write(`TAK_R_CHAIN_TIMEOUT, `TAK_CHAIN_TIMEOUT_RESET);
  endtask

  // A merged end-event word with a chain fault waits at m_mon, and a W1C of that flag meets it.
  // They meet when the write takes effect in the cycle after the word is taken.
  task automatic meet_chain_sticky(int round, ref int seen[3]);
    bit [7:0] tag = next_tag;
    bit [31:0] sticky;
    int id;
    longint taken;
    longint access;
    bit kept;
    mon_hold = 1;
    fault_event(`TAK_CF_COUNT);
    while (!(m_mon_tvalid && m_mon_tlast)) begin
      @(negedge clk);
      if (m_mon_tvalid && !m_mon_tlast) begin
        mon_hold = 0;
        @(negedge clk);
        mon_hold = 1;
      end
    end
    clocks(4);
    wait_axi_idle();
    @(negedge clk);
    id = axi_submit(1, `TAK_R_STICKY, 32'h1 << (`TAK_F_CHAIN_LSB + `TAK_CF_COUNT));
    repeat (round) @(negedge clk);
    mon_hold = 0;
    @(negedge clk);
    mon_hold = 1;
    axi_wait(id);
    wait_mon_end(tag);
    mon_hold = 0;
    taken = mon_end_cycle[tag];
    access = response_cycle;
    if (access - taken >= 0 && access - taken <= 2) seen[access - taken]++;
    kept = access <= taken + 1;
    wait_drained(50);
    reg_read(`TAK_R_STICKY, sticky);
    if (sticky[`TAK_F_CHAIN_LSB + `TAK_CF_COUNT] != kept)
      sb.error($sformatf("round %0d: W1C of CHAIN_COUNT taking effect at cycle %0d, merged end-event word taken at %0d: STICKY %08x",
                         round, access, taken, sticky));
    reg_write(`TAK_R_STICKY, CHAIN_STICKY);
  endtask

  task automatic test_chain_regs(); /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] level;
    bit [7:0] tag;
    tak_event ev;
    int seen[3] = '{0, 0, 0};
    int words;
    max_cycles = 600000;
    chain_bring_up(32'h0);

    // Reset values and the identity
    expect_reg(`TAK_R_ID, 32'h5441_4B12, 32'hFFFF_FFFF, "ID");
    expect_reg(`TAK_R_CHAIN, 32'h0, 32'hFFFF_FFFF, "CHAIN after the reset");
    expect_reg(`TAK_R_CHAIN_TIMEOUT, `TAK_CHAIN_TIMEOUT_RESET, 32'hFFFF_FFFF, "CHAIN_TIMEOUT after the reset");
    expect_reg(`TAK_R_CHAIN_STATUS, 32'h0, 32'hFFFF_FFFF, "CHAIN_STATUS after the reset");
    expect_reg(`TAK_R_CHAIN_LEVEL, 32'h0, 32'hFFFF_FFFF, "CHAIN_LEVEL after the reset");

    // Byte strobes, with run set, so that the active setting stays
    strobe_register(`TAK_R_CHAIN, 32'h0000_030F, 1, "CHAIN");
    strobe_register(`TAK_R_CHAIN_TIMEOUT, 32'h000F_FFFF, 1, "CHAIN_TIMEOUT");
    reg_write(`TAK_R_CHAIN_STATUS, 32'hFFFF_FFFF);
    partial_write(`TAK_R_CHAIN_LEVEL, 32'hFFFF_FFFF, 4'h5, UNMAPPED, 0);
    expect_reg(`TAK_R_CHAIN_STATUS, 32'h0, 32'hFFFF_FFFF, "CHAIN_STATUS after writes, with the reset setting active");
    expect_reg(`TAK_R_CHAIN_LEVEL, 32'h0, 32'hFFFF_FFFF, "CHAIN_LEVEL after writes");
    reg_write(`TAK_R_CHAIN_TIMEOUT, `TAK_CHAIN_TIMEOUT_RESET);

    // The active setting is taken when run is set, and only then
    reg_write(`TAK_R_CHAIN, CHAIN_MERGE);
    set_run(1);
    expect_chain_status(32'h0, 32'h3FF, "after CTRL rewrites run while it is set");
    set_run_quiet(0);
    expect_chain_status(32'h0, 32'h3FF, "after run is cleared");
    set_run_quiet(1);
    expect_chain_status(CHAIN_MERGE, 32'h3FF, "after run is set");
    chain_join();
    reg_write(`TAK_R_CHAIN, 32'h0103);
    chain_join(2);
    expect_chain_status(32'h2_0000 | CHAIN_MERGE, 32'h3_03FF, "after a CHAIN write while running");
    restart_run();
    expect_chain_status(32'h0103, 32'h3FF, "after the next run set");
    chain_join(2);
    wait_drained(50);
    set_run_quiet(0);
    reg_write(`TAK_R_CHAIN, CHAIN_MERGE);
    set_run_quiet(1);
    chain_join(2);

    // Upstream queue level, with no local event to take the words
    wait_drained(50);
    reg_write(`TAK_R_CTRL, 32'h5);
    merged_up_roads = 0;
    merged_faults = '{default: 0};
    wait_drained(50);
    expect_reg(`TAK_R_CHAIN_LEVEL, 32'h0, 32'hFFFF_FFFF, "CHAIN_LEVEL after a counter clear");
    tag = next_tag;
    ev = chain_event(tag);
    plan_open(tag);
    repeat (50) up_packet(tag, 1, tag);
    up_end(tag);
    words = frame_beats.size();
    up_send(0, 0, 0);
    wait_up_sent();
    clocks(10);
    reg_read(`TAK_R_CHAIN_LEVEL, level);
    // A word on its way into the queue may not be counted yet, so two fewer are accepted
    if (int'(level[`TAK_CHL_UP]) > words || int'(level[`TAK_CHL_UP]) < words - 2 || level[`TAK_CHL_LOCAL] != 0)
      sb.error($sformatf("CHAIN_LEVEL %08x with %0d upstream words waiting and no local event", level, words));
    local_send(ev);
    wait_drained(50);

    // Local queue level, with local events waiting for a late upstream frame
    tag = next_tag;
    for (int k = 0; k < 3; k++) begin
      ev = chain_event(tag + 8'(k));
      up_model_beats(ev);
      local_send(ev);
    end
    clocks(3000);
    up_send();
    wait_drained(50);
    reg_read(`TAK_R_CHAIN_LEVEL, level);
    if (level[`TAK_CHL_LOCAL] == 0 || level[`TAK_CHL_LOCAL] > `TAK_CHAIN_LOCAL_DEPTH ||
        int'(level[`TAK_CHL_UP]) < words - 2)
      sb.error($sformatf("CHAIN_LEVEL %08x after local events waited for their upstream frames", level));

    // Every chain flag, in STICKY, through IRQ_MASK and cleared by W1C with byte strobes
    reg_write(`TAK_R_STICKY, 32'hFFFF_FFFF);
    for (int fault = `TAK_CF_FORM; fault <= `TAK_CF_COUNT; fault++) begin
      if (fault == `TAK_CF_TIMEOUT) continue;
      fault_event(fault);
      wait_drained(50);
    end
    timeout_lost_events();
    check_reg(`TAK_R_STICKY, 32'hFFFF_FFFF, "STICKY after every chain fault");
    expect_reg(`TAK_R_STICKY, CHAIN_STICKY, CHAIN_STICKY, "STICKY after every chain fault");
    for (int c = 0; c < `TAK_CHAIN_FAULTS; c++) begin
      reg_write(`TAK_R_IRQ_MASK, 32'h1 << (`TAK_F_CHAIN_LSB + c));
      clocks(4);
      if (irq !== 1'b1) sb.error($sformatf("irq %0d with STICKY[%0d] set and unmasked", irq, `TAK_F_CHAIN_LSB + c));
    end
    reg_write(`TAK_R_IRQ_MASK, ~CHAIN_STICKY);
    clocks(4);
    if (irq !== 1'(tak_model_irq())) sb.error($sformatf("irq %0d with the chain flags masked, model %0d", irq, tak_model_irq()));
    reg_write(`TAK_R_IRQ_MASK, CHAIN_STICKY);
    partial_write(`TAK_R_STICKY, 32'hFFFF_FFFF, 4'h8, `TAK_R_STICKY, 32'hFF00_0000);
    expect_reg(`TAK_R_STICKY, 32'h00F0_0000, CHAIN_STICKY, "STICKY after a W1C of byte 3");
    clocks(4);
    if (irq !== 1'b1) sb.error("irq low with STICKY[23:20] set and unmasked");
    for (int c = 0; c < 4; c++) begin
      reg_write(`TAK_R_STICKY, 32'h1 << (`TAK_F_CHAIN_LSB + c));
      expect_reg(`TAK_R_STICKY, 32'h00F0_0000 & ~((32'h2 << (`TAK_F_CHAIN_LSB + c)) - 1), CHAIN_STICKY,
                 $sformatf("STICKY after a W1C of bit %0d", `TAK_F_CHAIN_LSB + c));
    end
    clocks(4);
    if (irq !== 1'b0) sb.error("irq high after every chain flag was cleared");
    reg_write(`TAK_R_IRQ_MASK, 32'h0);

    // W1C in the cycle the flag is set
    for (int round = 0; round < 6; round++) meet_chain_sticky(round, seen);
    $display("chain STICKY W1C: %0d, %0d and %0d writes 0, 1 and 2 cycles after the merged end-event word", seen[0],
             seen[1], seen[2]);
    if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0) sb.error("not every placement of the W1C was reached");

    // Counters against the model, then cleared
    chain_clean();
    wait_drained(50);
    for (int k = CHAIN_COUNTER_FIRST; k < COUNTERS; k++)
      check_reg(12'(`TAK_R_COUNTER0 + 4 * k), 32'hFFFF_FFFF, $sformatf("COUNTER%0d", k));
    reg_read(12'(`TAK_R_COUNTER0 + 4 * `TAK_C_CHAIN_ROADS), value);
    if (value != 32'(merged_up_roads))
      sb.error($sformatf("CHAIN_ROADS reads %0d, %0d upstream road words left m_mon", value, merged_up_roads));
    for (int c = 0; c < `TAK_CHAIN_FAULTS; c++) begin
      reg_read(12'(`TAK_R_COUNTER0 + 4 * (`TAK_C_CHAIN_FLAG0 + c)), value);
      if (value != 32'(merged_faults[c]))
        sb.error($sformatf("FLAG_CHAIN_%0d reads %0d, %0d merged end-event words had the fault", c, value,
                           merged_faults[c]));
    end
    reg_write(`TAK_R_CTRL, 32'h5);
    for (int k = CHAIN_COUNTER_FIRST; k < COUNTERS; k++)
      expect_reg(12'(`TAK_R_COUNTER0 + 4 * k), 32'h0, 32'hFFFF_FFFF, $sformatf("COUNTER%0d after a clear", k));
    expect_reg(`TAK_R_CHAIN_LEVEL, 32'h0, 32'hFFFF_FFFF, "CHAIN_LEVEL after a counter clear");
    chain_join(2);
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // A chip on its own with the monitor and bitmap enables toggled: the
  // monitor words with their new fields, and nothing on m_mon for an event
  // without monitor enable. Last, the same with the downstream bit set,
  // which sends an end-event word for every event (row 18).
  // ------------------------------------------------------------------
  bit solo_checking = 0;
  bit solo_monitor[256];
  bit solo_bitmap[256];
  bit solo_end[256];
  int solo_chip[256];
  bit solo_pending[256];
  int solo_frames = 0;

  always @(posedge clk)
    if (rst_n && solo_checking && m_mon_tvalid && mon_ready) begin
      bit [7:0] tag;
      tag = m_mon_tdata[31:30] == 2'd2 ? m_mon_tdata[7:0] : m_mon_tdata[20:13];
      if (m_mon_tdata[31:30] != 2'd2 && !solo_monitor[tag])
        sb.error($sformatf("cycle %0d: m_mon word %08x of event %0d, whose monitor is disabled", cycle, m_mon_tdata, tag));
      if (m_mon_tdata[31:30] == 2'd0 && (int'(m_mon_tdata[`TAK_MR_CHIP]) != solo_chip[tag] ||
                                         m_mon_tdata[`TAK_MR_BITMAP_FOLLOWS] != solo_bitmap[tag]))
        sb.error($sformatf("cycle %0d: road word %08x of event %0d, expected chip %0d and bitmap follows %0d", cycle,
                           m_mon_tdata, tag, solo_chip[tag], solo_bitmap[tag]));
      if (m_mon_tdata[31:30] == 2'd1 && !solo_bitmap[tag])
        sb.error($sformatf("cycle %0d: bitmap word %08x of event %0d, whose bitmap is disabled", cycle, m_mon_tdata, tag));
      if (m_mon_tdata[31:30] == 2'd2) begin
        if (!solo_end[tag])
          sb.error($sformatf("cycle %0d: end-event word %08x of event %0d, which sends none", cycle, m_mon_tdata, tag));
        if (m_mon_tdata[28:23] != 0)
          sb.error($sformatf("cycle %0d: end-event word %08x of a chip without upstream with chain bits set", cycle,
                             m_mon_tdata));
        solo_pending[tag] = 0;
        solo_frames++;
      end
    end

  task automatic test_chain_solo(); /*verilator no_inline_task*/
    bit [31:0] settings[4] = '{32'h0000, 32'h0005, 32'h000F, 32'h0206};
    max_cycles = 400000;
    chain_bring_up(32'h0);
    solo_checking = 1;
    foreach (settings[c]) begin
      if (c > 0) begin
        wait_drained(50);
        set_run_quiet(0);
        reg_write(`TAK_R_CHAIN, settings[c]);
        set_run_quiet(1);
      end
      for (int mode = 0; mode < 4; mode++) begin
        bit monitor = mode < 2;
        bit bitmap = mode % 2 == 0;
        commit_idle(mode0(6, 8'h0, 1, bitmap, 1, monitor, 16, 0), mode1(16'h0, 256));
        repeat (3) begin
          tak_event ev = chain_event(next_tag);
          solo_monitor[ev.tag] = monitor;
          solo_bitmap[ev.tag] = bitmap;
          solo_end[ev.tag] = monitor || settings[c][`TAK_CH_DOWN];
          solo_chip[ev.tag] = int'(settings[c][`TAK_CH_ID]);
          solo_pending[ev.tag] = solo_end[ev.tag];
          local_send(ev);
        end
      end
    end
    wait_drained(50);
    foreach (solo_pending[t]) if (solo_pending[t]) sb.error($sformatf("no m_mon end-event word of event %0d", t));
    solo_checking = 0;
    $display("chain_solo: %0d m_mon frames checked", solo_frames);
    chain_finish();
  endtask

  // ------------------------------------------------------------------
  // Requests that meet
  // ------------------------------------------------------------------
  // The merge waits for the upstream of an event whose local end-event word
  // has reached tak_chain. A road word with bitmap follows set is no item,
  // so it restarts the timeout counter and leaves it counting.
  task automatic wait_local_end(bit [7:0] tag);
`ifdef TAK_GLS
    $fatal(1, "TEST FAILED: the meets need the local end-event word inside the design, not a netlist");
`endif
    while (local_end_cycle[tag] < 0) @(posedge clk);
  endtask

  task automatic meet_word_timeout(int offset, int timeout, ref int outcomes[2]);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    longint start;
    bit fires = offset > 0;
    bit [31:0] road = mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1);
    bit [31:0] bitmap = mon_bitmap(8'hA5, tag);
    local_send(ev);
    wait_local_end(tag);
    start = local_end_cycle[tag] + 40;
    up_word(road);
    up_send_at(start);
    up_word(bitmap);
    up_send_at(start + timeout + offset);
    up_word(mon_end(tag, 1, 0, 0, 0, 0), 1);
    up_send(start + timeout + offset + 10, 0, 0);
    plan_open(tag, fires ? 5'h1 << `TAK_CF_TIMEOUT : 5'h0);
    if (!fires) begin
      plan_words[tag].push_back(road);
      plan_words[tag].push_back(bitmap);
    end
    wait_up_sent();
    wait_mon_end(tag);
    outcomes[fires]++;
    if (fires) begin
      ev = chain_event(next_tag);
      up_model_beats(ev);
      up_send();
      wait_up_sent();
      clocks(50);
      local_send(ev);
    end
    wait_drained(50);
  endtask

  // A flush that takes effect in the cycle the timeout fires wins
  task automatic meet_flush_timeout(int offset, int timeout, int latency, ref int placements[3]);
    bit [7:0] tag = next_tag;
    tak_event ev = chain_event(tag);
    longint start;
    longint fire;
    longint flush;
    bit [31:0] status;
    bit [31:0] sticky;
    reg_write(`TAK_R_STICKY, CHAIN_STICKY);
    local_send(ev);
    wait_local_end(tag);
    start = local_end_cycle[tag] + 40;
    up_word(mon_road(urange(0, 4095), 0, tag, UP_CHIP, 1));
    up_send_at(start);
    fire = start + timeout;
    while (cycle < fire + offset - latency) @(posedge clk);
    reg_write(`TAK_R_CTRL, 32'h3);
    flush = response_cycle;
    if (flush - fire >= -1 && flush - fire <= 1) placements[flush - fire + 1]++;
    wait_flush_done();
    wait_drained(50);
    reg_read(`TAK_R_STICKY, sticky);
    reg_read(`TAK_R_CHAIN_STATUS, status);
    if (flush <= fire && (sticky[`TAK_F_CHAIN_LSB + `TAK_CF_TIMEOUT] || status[`TAK_CHS_LOST]))
      sb.error($sformatf("flush taking effect at cycle %0d, timeout due at %0d: STICKY %08x CHAIN_STATUS %08x", flush,
                         fire, sticky, status));
    reg_write(`TAK_R_STICKY, CHAIN_STICKY);

    // The rest of the cut frame is dropped as the frame open at the flush, then a join
    up_word(mon_bitmap(8'h5A, tag));
    up_end(tag, 1);
    up_send();
    chain_clean();
    wait_drained(50);
  endtask

  function automatic string word_offsets(int offsets[$]);
    string text = "";
    foreach (offsets[i]) text = {text, $sformatf(" %0d", offsets[i])};
    return text;
  endfunction

  task automatic test_chain_meets(); /*verilator no_inline_task*/
    int outcomes[2] = '{0, 0};
    int placements[3] = '{0, 0, 0};
    int offsets[$];
    int latency;
    bit [7:0] tag;
    tak_event ev;
    longint start;
    max_cycles = 800000;
    chain_bring_up(CHAIN_MERGE, 400);
    chain_join();

    // s_chain word in the cycle the timeout would fire, and one cycle either side
    for (int offset = -2; offset <= 2; offset++) meet_word_timeout(offset, 400, outcomes);
    $display("chain_meets: %0d rounds without the timeout, %0d with it", outcomes[0], outcomes[1]);

    // Flush in the cycle the timeout fires: the write latency is measured first
    wait_axi_idle();
    start = cycle;
    reg_write(`TAK_R_IRQ_MASK, 32'h0);
    latency = int'(response_cycle - start);
    for (int offset = -1; offset <= 1; offset++) meet_flush_timeout(offset, 400, latency, placements);
    $display("chain_meets: flushes at %0d, %0d and %0d cycles from the timeout", placements[0], placements[1], placements[2]);
    if (placements[0] == 0 || placements[1] == 0 || placements[2] == 0)
      sb.error("not every placement of the flush against the timeout was reached");

    // Upstream end word around the local end-event word, so that both reach the merge in one cycle
    // in one of the rounds, and the merged end-event word is the same in every round. The local
    // event has no hit, so its end-event word reaches tak_chain a fixed time after the layers end.
    latency = -1;
    for (int offset = -8; offset <= 8; offset++) begin
      longint last_hit;
      tag = next_tag;
      ev = new(tag);
      plan_open(tag);
      up_packets(tag, 2, tag);
      up_send(0, 0, 0);
      wait_up_sent();
      local_send(ev, cycle + 20);
      if (latency >= 0) begin
        up_end(tag);
        up_send_at(cycle + 21 + latency + offset);
      end
      wait_local_end(tag);
      last_hit = tag_last_input[tag];
      if (latency < 0) begin
        latency = int'(local_end_cycle[tag] - last_hit);
        up_end(tag);
        up_send();
      end else if (local_end_cycle[tag] - last_hit != latency)
        $display("chain_meets: the local end-event word of tag %0d reached tak_chain %0d cycles after the last hit, not %0d",
                 tag, local_end_cycle[tag] - last_hit, latency);
      wait_up_sent();
      offsets.push_back(int'(chain_accept_cycle - local_end_cycle[tag]));
      wait_drained(50);
    end
    $display("chain_meets: upstream end words taken%s cycles after the local end-event word reached tak_chain",
             word_offsets(offsets));

    // CHAIN and CHAIN_TIMEOUT writes while events are merged
    reg_write(`TAK_R_CHAIN_TIMEOUT, 4000);
    for (int k = 0; k < 3; k++) chain_clean();
    reg_write(`TAK_R_CHAIN, 32'h0005);
    for (int k = 0; k < 3; k++) chain_clean();
    wait_drained(50);
    expect_chain_status(CHAIN_MERGE, 32'h3FF, "after a CHAIN write while events merge");
    tag = next_tag;
    local_send(chain_event(tag));
    wait_local_end(tag);
    clocks(500);
    plan_open(tag, 5'h1 << `TAK_CF_TIMEOUT);
    reg_write(`TAK_R_CHAIN_TIMEOUT, 100);
    start = response_cycle;
    wait_mon_end(tag);
    if (mon_end_cycle[tag] > start + 20)
      sb.error($sformatf("CHAIN_TIMEOUT below the running count written at cycle %0d, the timeout closed the event at %0d",
                         start, mon_end_cycle[tag]));
    reg_write(`TAK_R_CHAIN_TIMEOUT, 0);
    ev = chain_event(next_tag);
    up_model_beats(ev);
    up_send();
    wait_up_sent();
    clocks(50);
    local_send(ev);
    wait_drained(50);

    // Run set while an event waits in the merge: it keeps its fault and its setting
    tag = next_tag;
    ev = chain_event(tag);
    plan_open(tag, 5'h1 << `TAK_CF_FORM);
    up_packets(tag, 1, tag);
    up_word(mon_bitmap(8'h11, tag));
    up_send();
    local_send(ev);
    wait_local_end(tag);
    wait_up_sent();
    clocks(50);
    set_run_quiet(0);
    reg_write(`TAK_R_CHAIN, 32'h0103);
    set_run_quiet(1);
    clocks(100);
    if (mon_end_cycle[tag] >= 0) sb.error($sformatf("event %0d was merged before its upstream frame ended", tag));
    up_packets(tag, 1, tag);
    up_end(tag, 2);
    up_send();
    chain_join(3);
    expect_chain_status(32'h2_0103, 32'h3_03FF, "after the run set with an event waiting");
    chain_finish();
  endtask

  function automatic bit chain_test(string name);
    return name.len() > 6 && name.substr(0, 5) == "chain_";
  endfunction

  task automatic run_chain_test(string name);
    case (name)
      "chain_parity_road": test_chain_parity("road");
      "chain_parity_bitmap": test_chain_parity("bitmap");
      "chain_parity_end": test_chain_parity("end");
      "chain_parity_follows": test_chain_parity("follows");
      "chain_tag_behind": test_chain_tag("behind");
      "chain_tag_missing": test_chain_tag("missing");
      "chain_tag_repeated": test_chain_tag("repeated");
      "chain_tag_cut": test_chain_tag("cut");
      "chain_count": test_chain_count();
      "chain_timeout_lost": test_chain_timeout_lost();
      "chain_spy": test_chain_spy();
      "chain_flush": test_chain_flush();
      "chain_stopped": test_chain_stopped();
      "chain_reset": test_chain_reset();
      "chain_regs": test_chain_regs();
      "chain_solo": test_chain_solo();
      "chain_meets": test_chain_meets();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
