// Port resets, flushes and mode commits at chosen moments of traffic

  // ------------------------------------------------------------------
  // Moments. Each run stops the traffic in one state, applies the port
  // reset or a flush there, and offers a transfer on every port for the
  // first cycle after it ends.
  // ------------------------------------------------------------------
  localparam int MOMENT_IDLE = 0;
  localparam int MOMENT_EVENT = 1;
  localparam int MOMENT_READOUT = 2;
  localparam int MOMENT_FIT = 3;
  localparam int MOMENT_LOAD = 4;
  localparam int MOMENT_AXI = 5;
  localparam int MOMENT_CHECK = 6;

  localparam int AXI_HELD_RESPONSE = 0;
  localparam int AXI_HELD_DATA = 1;
  localparam int AXI_ADDRESS_ONLY = 2;
  localparam int AXI_WRITE_DATA_ONLY = 3;
  localparam int AXI_WRITE_PENDING = 4;
  localparam int AXI_PHASES = 5;

  // Pattern addresses whose write was under way at a reset in a load
  int unloaded[$];

  // Hits reach the model a set number of cycles after the port takes them,
  // where a run asks for it, so that a commit written just after the first
  // words of an event still finds that event unstarted in the model. The
  // model then waits for the generation of the event's end-event word.
  typedef struct {
    int        layer;
    bit [31:0] data;
    bit [7:0]  tag;
    bit        last;
    longint    due;
  } delayed_hit_t;

  int           model_hit_delay = 0;
  delayed_hit_t delayed_hits[$];

  function automatic void model_hit(int layer, bit [31:0] data, bit [7:0] tag, bit last);
    delayed_hit_t hit;
    if (model_hit_delay == 0) begin
      tak_model_hit(layer, data, int'(tag), int'(last));
      return;
    end
    hit.layer = layer;
    hit.data = data;
    hit.tag = tag;
    hit.last = last;
    hit.due = cycle + model_hit_delay;
    delayed_hits.push_back(hit);
  endfunction

  task automatic wait_model_drained();
    wait_sent();
    while (delayed_hits.size() > 0) @(posedge clk);
    wait_drained(50);
  endtask

  always @(posedge clk)
    if (!rst_n) delayed_hits.delete();
    else
      while (delayed_hits.size() > 0 && delayed_hits[0].due <= cycle) begin
        tak_model_hit(delayed_hits[0].layer, delayed_hits[0].data, int'(delayed_hits[0].tag), int'(delayed_hits[0].last));
        void'(delayed_hits.pop_front());
      end

  // Output words seen between the end of a reset and the next run
  bit     outputs_quiet_check = 0;
  longint outputs_quiet_track = 0;
  longint outputs_quiet_mon = 0;

  always @(posedge clk)
    if (outputs_quiet_check && rst_n) begin
      if (m_track_tvalid) outputs_quiet_track++;
      if (m_mon_tvalid) outputs_quiet_mon++;
    end

  function automatic int moment_code(string name);
    case (name)
      "idle": return MOMENT_IDLE;
      "event": return MOMENT_EVENT;
      "readout": return MOMENT_READOUT;
      "fit": return MOMENT_FIT;
      "load": return MOMENT_LOAD;
      "axi": return MOMENT_AXI;
      "check": return MOMENT_CHECK;
      default: $fatal(1, "TEST FAILED: unknown moment %s", name);
    endcase
    return MOMENT_IDLE;
  endfunction

  // Events with many roads, so that frames on m_mon and m_track are long
  function automatic tak_event road_heavy_event(bit [7:0] tag);
    tak_event ev = gen.random_event(tag, 24, 16'h0);
    ev.word_gap_percent = 5;
    ev.word_gap_max = 4;
    return ev;
  endfunction

  // Every lane inside one event, between words
  task automatic reach_mid_event(bit streaming);
    bit [7:0] tag = next_tag;
    tak_event ev = gen.random_event(tag, 6, 16'h0);
    longint start = cycle;
    int depth = streaming ? urange(10, 60) : 30;
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 80) gen.add_noise(ev, l);
    if (streaming) begin
      ev.word_gap_percent = 30;
      ev.word_gap_max = 3;
    end else begin
      ev.pause_index = 30;
      ev.pause_gap = 400;
    end
    send_next(ev);
    while (!layers_reached(tag, depth)) begin
      @(posedge clk);
      if (cycle > start + 20000) $fatal(1, "TEST FAILED: event %0d never reached the middle of every lane", tag);
    end
    if (!streaming) clocks(urange(2, 40));
  endtask

  // m_mon stalled inside a frame, with the road path backed up behind it
  task automatic reach_readout(int words);
    longint start = cycle;
    while (!(mon_open_words >= words && m_mon_tvalid && !m_mon_tlast)) begin
      if (queued_words() < 40) send_next(road_heavy_event(next_tag));
      @(posedge clk);
      if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_mon never reached word %0d of a frame", words);
    end
    mon_hold = 1;
    repeat (2) send_next(road_heavy_event(next_tag));
    clocks(400);
  endtask

  // m_track stalled inside a frame, with tracks queued behind it
  task automatic reach_fit(int words);
    longint start = cycle;
    track_hold_after = words;
    while (!(track_hold && m_track_tvalid)) begin
      if (queued_words() < 40) send_next(road_heavy_event(next_tag));
      @(posedge clk);
      if (cycle > start + 50000) $fatal(1, "TEST FAILED: m_track never stalled inside a frame");
    end
    repeat (2) send_next(road_heavy_event(next_tag));
    clocks(600);
  endtask

  // Run clear and a pattern packet of a new bank part-way in
  task automatic reach_mid_load(ref int beats_total);
    load_beat_t beats[$];
    int left;
    wait_drained(50);
    set_run_quiet(0);
    wait_status_idle();
    tables.random_bank(PATTERNS, 5, 30, 25);
    tables.pack_patterns(beats, 0, PATTERNS);
    beats_total = beats.size();
    left = urange(40, beats.size() - 2);
    foreach (beats[i]) load_queue.push_back(beats[i]);
    while (load_queue.size() > left) @(posedge clk);
  endtask

  // Every pattern gets one superstrip on layer 0, so that a check on it
  // fires the whole bank and stays busy for some hundred cycles
  localparam bit [15:0] CHECK_SS = 16'h3333;

  function automatic void share_layer0_superstrip();
    for (int a = 0; a < PATTERNS; a++) if (tables.pattern[a] != 0) tables.pattern[a][15:0] = CHECK_SS;
  endfunction

  // Run clear and a check busy
  task automatic reach_check();
    bit [31:0] status;
    wait_drained(50);
    set_run_quiet(0);
    wait_status_idle();
    reg_write(`TAK_R_CHECK_WORD0, {16'h0, CHECK_SS});
    reg_write(`TAK_R_CHECK_CTRL, 32'h101);
    clocks(urange(5, 250));
    reg_read(`TAK_R_CHECK_STATUS, status);
    if (!status[16]) sb.error($sformatf("CHECK_STATUS %08x: the check ended before the reset or flush", status));
  endtask

  // One AXI4-Lite transfer left in a given phase, with hit traffic running.
  // A pending write is one whose beats were taken but whose response is not
  // yet raised, so it has not taken effect when rst_n is sampled low.
  task automatic reach_mid_axi(int phase, int round);
    bit [11:0] pending_address[4] = '{`TAK_R_CTRL, `TAK_R_COMMIT, `TAK_R_MODE0, `TAK_R_TIMEOUT};
    bit [31:0] pending_data[4] = '{32'h1, 32'h0, 32'h0001_7004, 32'd7000};
    int id;
    longint start = cycle;
    repeat (3) send_next(road_heavy_event(next_tag), cycle + urange(0, 40));
    clocks(urange(50, 300));
    wait_axi_idle();
    @(negedge clk);
    case (phase)
      AXI_HELD_RESPONSE: begin
        axi_bready = 1'b0;
        id = axi_submit(1, `TAK_R_TIMEOUT, 32'd7000);
        while (!(axi_state == AXI_WRITE_RESP && s_axil_bvalid) && cycle < start + 5000) @(negedge clk);
      end
      AXI_HELD_DATA: begin
        axi_rready = 1'b0;
        id = axi_submit(0, `TAK_R_MODE1, 0);
        while (!(axi_state == AXI_READ_DATA && s_axil_rvalid) && cycle < start + 5000) @(negedge clk);
      end
      AXI_ADDRESS_ONLY: begin
        axi_awaddr <= `TAK_R_MODE0;
        axi_awvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_awready && cycle < start + 20);
        if (s_axil_awready) axi_awvalid <= 1'b0;
        $display("write address alone %0s", s_axil_awready ? "taken" : "left waiting");
      end
      AXI_WRITE_PENDING: begin
        int which = (round / AXI_PHASES) % 4;
        int delay = urange(0, 2);
        id = axi_submit(1, pending_address[which], pending_data[which]);
        while (!axi_accept_cycle.exists(id)) @(negedge clk);
        repeat (delay) @(negedge clk);
        $display("write of %08x to %03x taken at cycle %0d, port reset requested %0d cycles later", pending_data[which],
                 pending_address[which], axi_accept_cycle[id], delay);
        return;
      end
      default: begin
        axi_wdata <= 32'h0FED_CBA5;
        axi_wvalid <= 1'b1;
        do @(posedge clk); while (!s_axil_wready && cycle < start + 20);
        if (s_axil_wready) axi_wvalid <= 1'b0;
        $display("write data alone %0s", s_axil_wready ? "taken" : "left waiting");
      end
    endcase
    if (phase < AXI_ADDRESS_ONLY && cycle >= start + 5000) sb.error($sformatf("AXI4-Lite phase %0d never reached", phase));
    clocks(urange(1, 6));
  endtask

  // Withdraws whatever the sources still present, once rst_n is low, and
  // queues one transfer per port: a new event on every lane, a whole table
  // load, and a register access chosen by the round, or a CTRL write of the
  // value given by +first_ctrl in every round
  int first_ctrl = -1;

  function automatic int first_access(int round);
    return first_ctrl >= 0 ? 3 : round % 3;
  endfunction

  task automatic offer_first_transfers(int round, ref int axi_id);
    load_beat_t beats[$];
    tak_event ev;
    for (int l = 0; l < 8; l++) begin
      hit_queue[l].delete();
      hit_valid[l] <= 1'b0;
    end
    hit_hold = 0;
    lane_budget = '{default: -1};
    load_queue.delete();
    load_valid <= 1'b0;
    axi_awvalid <= 1'b0;
    axi_wvalid <= 1'b0;
    axi_bready = 1'b1;
    axi_rready = 1'b1;

    // Outputs ready from the first cycle on
    track_hold = 0;
    track_hold_after = 0;
    mon_hold = 0;
    track_stall_left = 0;
    mon_stall_left = 0;
    track_ready_percent = 100;
    mon_ready_percent = 100;

    lane_first_accept = '{default: -1};
    load_first_accept = -1;
    ev = new(next_tag);
    for (int l = 0; l < 8; l++) repeat (urange(0, 3)) gen.add_noise(ev, l);
    send_next(ev);
    tables.pack_all(beats, PATTERNS);
    foreach (beats[i]) load_queue.push_back(beats[i]);
    case (first_access(round))
      0: axi_id = axi_submit(1, `TAK_R_IRQ_MASK, 32'h0000_1F00 | round);
      1: axi_id = axi_submit(0, `TAK_R_TIMEOUT, 0);
      2: axi_id = axi_submit_pair(`TAK_R_FREEZE_MASK, freeze_value(round), `TAK_R_FREEZE_MASK);
      default: axi_id = axi_submit(1, `TAK_R_CTRL, first_ctrl);
    endcase
  endtask

  // Freeze mask bits 13 and up have no effect, so the spy keeps recording
  function automatic bit [31:0] freeze_value(int round);
    return 32'h5A00_0000 | (round << 16);
  endfunction

  // Every port but s_load took its transfer at the first edge with rst_n high
  task automatic check_first_transfers(string source, int round, int axi_id, longint first);
    for (int l = 0; l < 8; l++)
      if (lane_first_accept[l] != first)
        sb.error($sformatf("%s round %0d: s_hit lane %0d took its first word at cycle %0d, first cycle %0d", source,
                           round, l, lane_first_accept[l], first));
    axi_wait(axi_id);
    if (axi_accept_cycle[axi_id] != first)
      sb.error($sformatf("%s round %0d: AXI4-Lite %0s taken at cycle %0d, first cycle %0d", source, round,
                         first_access(round) == 1 ? "read" : "write", axi_accept_cycle[axi_id], first));
    case (first_access(round))
      1:
      if (axi_result[axi_id] != `TAK_TIMEOUT_RESET)
        sb.error($sformatf("%s round %0d: TIMEOUT read in the first cycle gives %08x", source, round,
                           axi_result[axi_id]));
      2: begin
        bit [31:0] written = freeze_value(round);
        bit after = axi_read_accept_cycle[axi_id] > axi_accept_cycle[axi_id];
        if (axi_result[axi_id] != (after ? written : 32'h0))
          sb.error($sformatf("%s round %0d: FREEZE_MASK read at cycle %0d gives %08x, write taken at cycle %0d", source,
                             round, axi_read_accept_cycle[axi_id], axi_result[axi_id], axi_accept_cycle[axi_id]));
      end
      default: ;
    endcase

    // s_load waits for the copy walk
    check_walk(first, $sformatf("%s round %0d", source, round));
    check_load_after_walk(first, $sformatf("%s round %0d", source, round));
  endtask

  task automatic reset_at(int moment, int round, int length);
    int axi_id;
    int load_total = 0;
    longint first;
    case (moment)
      MOMENT_IDLE: wait_drained(50);
      MOMENT_EVENT: reach_mid_event(round % 2 == 1);
      MOMENT_READOUT: reach_readout(urange(1, 16));
      MOMENT_FIT: reach_fit(urange(1, 12));
      MOMENT_LOAD: reach_mid_load(load_total);
      MOMENT_CHECK: reach_check();
      default: reach_mid_axi(round % AXI_PHASES, round);
    endcase
    if (moment != MOMENT_AXI) wait_axi_idle();

    // Patterns near the cut are left out of the reload, so a write that
    // was in the bank tree at the reset must not show up later
    if (moment == MOMENT_LOAD) begin
      int cut = (load_total - load_queue.size() - 2) / 3;
      unloaded.delete();
      for (int a = cut - 6; a <= cut + 2; a++)
        if (a >= 0 && a < PATTERNS) begin
          unloaded.push_back(a);
          tables.marked[a] = 0;
        end
    end
    $display("round %0d: port reset for %0d cycles at cycle %0d, %0d hit words and %0d load beats queued, m_track %0s, m_mon %0s",
             round, length, cycle, queued_words(), load_queue.size(), track_hold ? "held" : "free",
             mon_hold ? "held" : "free");

    reset_request = length;
    do @(negedge clk); while (rst_n);
    offer_first_transfers(round, axi_id);
    do @(negedge clk); while (!rst_n);
    first = reset_release_cycle;
    outputs_quiet_track = 0;
    outputs_quiet_mon = 0;
    outputs_quiet_check = 1;
    @(negedge clk);
    check_first_transfers("port reset", round, axi_id, first);

    // Tables back, nothing on the outputs while run is clear
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    wait_sent();
    clocks(40);
    check_registers($sformatf("after the port reset of round %0d", round));
    expect_reg(`TAK_R_CHECK_STATUS, 32'h0, 32'hFFFF_FFFF, "CHECK_STATUS after the port reset");
    expect_reg(`TAK_R_CHECK_CTRL, 32'h0, 32'hFFFF_FFFF, "CHECK_CTRL after the port reset");
    expect_reg(`TAK_R_CHECK_WORD0, 32'h0, 32'hFFFF_FFFF, "CHECK_WORD0 after the port reset");
    expect_reg(`TAK_R_CHECK_RESULT, 32'h0, 32'hFFFF_FFFF, "CHECK_RESULT after the port reset");
    outputs_quiet_check = 0;
    if (outputs_quiet_track != 0 || outputs_quiet_mon != 0)
      sb.error($sformatf("round %0d: tvalid high after the port reset with run clear, m_track in %0d cycles, m_mon in %0d",
                         round, outputs_quiet_track, outputs_quiet_mon));
  endtask

  task automatic test_reset_at(); /*verilator no_inline_task*/
    string name = "idle";
    int moment;
    int rounds = 12;
    bit [31:0] m0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 5);
    bit [31:0] m1 = mode1(16'h0, 256);
    void'($value$plusargs("moment=%s", name));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("first_ctrl=%d", first_ctrl));
    moment = moment_code(name);
    max_cycles = 200000 + 60000 * rounds;
    check_reset_ports = 1;
    random_tables();
    if (moment == MOMENT_CHECK) share_layer0_superstrip();
    bring_up(PATTERNS, m0, m1, 8000);
    random_events(3, 5, 0, 20);
    for (int round = 0; round < rounds; round++) begin
      int length = round == 0 ? 1 : (round == 1 ? 2 : urange(3, 12));
      reset_at(moment, round, length);
      commit(m0, m1, 0, 0);
      set_run_quiet(1);
      track_ready_percent = 80;
      mon_ready_percent = 80;
      if (moment == MOMENT_LOAD) check_unloaded(round);
      random_events(urange(4, 6), 5, 0, 20);
      wait_drained(50);
    end
  endtask

  // Every pattern left out of the reload is planted, and none may fire
  task automatic check_unloaded(int round);
    tak_event ev = new(next_tag);
    road_log.delete();
    foreach (unloaded[i]) if (tables.pattern[unloaded[i]] != 0) gen.plant(ev, unloaded[i], 8'hFF, 1, 1, 0);
    ev.shuffle_hits();
    send_next(ev);
    wait_drained(50);
    foreach (road_log[i])
      if (unloaded.find_first_index(x) with (x == road_log[i]).size() > 0)
        sb.error($sformatf("round %0d: pattern %0d fired after a port reset cut its load and no reload", round, road_log[i]));
    $display("round %0d: patterns %0d to %0d left unloaded after the reset, %0d roads fired", round, unloaded[0],
             unloaded[unloaded.size() - 1], road_log.size());
    foreach (unloaded[i]) tables.marked[unloaded[i]] = 1;
  endtask

  // ------------------------------------------------------------------
  // Flush at the same moments. The flush ends in the first cycle in which
  // s_hit_tready is high again (the FIFOs are empty). The words queued for
  // after it are presented from the cycle after the write is accepted, so
  // they wait through the whole flush, and STATUS is polled across it.
  // ------------------------------------------------------------------
  bit     flush_watch = 0;
  longint flush_response_cycle = -1;
  longint flush_end_cycle = -1;
  longint load_ready_cycle = -1;
  bit     flush_lanes_split = 0;
  int     flush_load_ready = 0;

  always @(posedge clk)
    if (flush_watch && rst_n) begin
      if (flush_response_cycle < 0 && s_axil_bvalid) flush_response_cycle = cycle;
      if (flush_response_cycle >= 0 && flush_end_cycle < 0) begin
        if (s_hit_tready != 8'h0) begin
          flush_end_cycle = cycle;
          if (s_hit_tready != 8'hFF) flush_lanes_split = 1;
        end else if (s_load_tready) flush_load_ready++;
      end
      if (flush_end_cycle >= 0 && load_ready_cycle < 0 && s_load_tready) load_ready_cycle = cycle;
    end

  // Lanes stop between words. A lane inside an event keeps the rest of it,
  // which it sends first after the flush and which is dropped while it
  // joins. Other words are dropped from the queues.
  function automatic int keep_tails();
    int tails = 0;
    for (int l = 0; l < 8; l++) begin
      int keep = 0;
      if (lane_in_event[l])
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            keep = i + 1;
            break;
          end
      while (hit_queue[l].size() > keep) void'(hit_queue[l].pop_back());
      if (keep > 0) begin
        hit_queue[l][0].gap = 0;
        tails++;
      end
    end
    return tails;
  endfunction

  task automatic flush_at(int moment, int round);
    int load_total = 0;
    int status_ids[$];
    int tails;
    int id;
    bit run;
    bit held;
    bit offered[8];
    longint accepted;
    longint start;
    case (moment)
      MOMENT_IDLE: begin
        wait_drained(50);
        if (round % 2 == 1) set_run_quiet(0);
      end
      MOMENT_EVENT: reach_mid_event(round % 2 == 1);
      MOMENT_READOUT: reach_readout(urange(1, 16));
      MOMENT_FIT: reach_fit(urange(1, 12));
      MOMENT_LOAD: reach_mid_load(load_total);
      MOMENT_CHECK: reach_check();
      default: repeat (3) send_next(road_heavy_event(next_tag), cycle + urange(0, 40));
    endcase
    run = tb_run;
    held = track_hold || mon_hold;
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    tails = keep_tails();
    wait_axi_idle();

    // Without tails the next event waits on every lane, otherwise it
    // follows the tails once they are gone
    if (tails == 0) send_next(road_heavy_event(next_tag));
    for (int l = 0; l < 8; l++) offered[l] = hit_queue[l].size() > 0;
    $display("round %0d: flush at cycle %0d, run %0d, %0d lanes inside an event, %0d load beats queued, m_track %0s, m_mon %0s",
             round, cycle, run, tails, load_queue.size(), track_hold ? "held" : "free", mon_hold ? "held" : "free");

    flush_response_cycle = -1;
    flush_end_cycle = -1;
    load_ready_cycle = -1;
    flush_lanes_split = 0;
    flush_load_ready = 0;
    flush_watch = 1;
    if (moment == MOMENT_AXI) begin
      axi_ready_percent = 40;
      id = axi_submit_pair(`TAK_R_CTRL, {29'h0, 1'b0, 1'b1, run}, `TAK_R_STATUS);
    end else id = axi_submit(1, `TAK_R_CTRL, {29'h0, 1'b0, 1'b1, run});
    start = cycle;
    while (!axi_accept_cycle.exists(id) && cycle < start + 2000) @(negedge clk);
    accepted = axi_accept_cycle[id];
    lane_first_accept = '{default: -1};
    for (int l = 0; l < 8; l++) if (offered[l]) hit_queue[l][0].not_before = accepted + 2;
    hit_hold = 0;
    while (flush_response_cycle < 0 && cycle < start + 2000) @(negedge clk);
    load_first_accept = -1;
    if (held) begin
      clocks(urange(20, 200));
      track_hold = 0;
      track_hold_after = 0;
      mon_hold = 0;
    end
    while (flush_end_cycle < 0 && cycle < start + 50000) begin
      if (axi_queue.size() == 0 && axi_state == AXI_IDLE) status_ids.push_back(axi_submit(0, `TAK_R_STATUS, 0));
      @(posedge clk);
    end
    repeat (3) status_ids.push_back(axi_submit(0, `TAK_R_STATUS, 0));
    foreach (status_ids[i]) axi_wait(status_ids[i]);
    axi_wait(id);
    axi_ready_percent = 100;
    axi_bready = 1'b1;
    axi_rready = 1'b1;
    flush_watch = 0;

    // The first cycle after the flush
    if (flush_end_cycle < 0) begin
      sb.error($sformatf("round %0d: s_hit_tready never rose after the flush", round));
      return;
    end
    if (flush_lanes_split)
      sb.error($sformatf("round %0d: only some lanes ready in cycle %0d, the first after the flush", round, flush_end_cycle));
    for (int l = 0; l < 8; l++)
      if (offered[l] && lane_first_accept[l] != flush_end_cycle)
        sb.error($sformatf("round %0d: s_hit lane %0d took its first word after the flush at cycle %0d, the flush ended at %0d",
                           round, l, lane_first_accept[l], flush_end_cycle));
    if (flush_load_ready > 0)
      sb.error($sformatf("round %0d: s_load tready high in %0d cycles while the flush was busy", round, flush_load_ready));
    // With run clear and nothing else under way both inputs open together.
    // A load or a check may keep the datapath busy a little longer.
    if (!run && moment == MOMENT_IDLE && load_ready_cycle != flush_end_cycle)
      sb.error($sformatf("round %0d: s_load tready rose at cycle %0d with run clear and the datapath idle, s_hit tready at %0d",
                         round, load_ready_cycle, flush_end_cycle));
    else if (!run && load_ready_cycle != flush_end_cycle)
      $display("round %0d: s_load tready rose at cycle %0d with run clear, %0d cycles after s_hit tready", round,
               load_ready_cycle, load_ready_cycle - flush_end_cycle);
    if (moment == MOMENT_LOAD && load_first_accept != load_ready_cycle)
      sb.error($sformatf("round %0d: s_load took its first beat after the flush at cycle %0d, tready rose at %0d", round,
                         load_first_accept, load_ready_cycle));
    foreach (status_ids[i]) begin
      longint taken = axi_accept_cycle[status_ids[i]];
      bit [31:0] value = axi_result[status_ids[i]];
      if (taken > flush_end_cycle && value[2])
        sb.error($sformatf("round %0d: STATUS read at cycle %0d shows the flush busy, s_hit tready rose at %0d", round,
                           taken, flush_end_cycle));
      if (taken > flush_response_cycle && taken < flush_end_cycle - 1 && !value[2])
        sb.error($sformatf("round %0d: STATUS read at cycle %0d shows no flush, s_hit tready low until %0d", round,
                           taken, flush_end_cycle));
    end
    $display("round %0d: write taken at cycle %0d, response at %0d, lanes ready at %0d, s_load ready at %0d, %0d STATUS reads",
             round, accepted, flush_response_cycle, flush_end_cycle, load_ready_cycle, status_ids.size());
    if (moment == MOMENT_CHECK) begin
      bit [31:0] value;
      reg_read(`TAK_R_CHECK_STATUS, value);
      if (value[17:16] != 2'b00) sb.error($sformatf("round %0d: CHECK_STATUS %08x after a flush during the check", round, value));
      reg_write(`TAK_R_STICKY, 32'h1 << `TAK_F_CHECK_OVF);
    end

    // A load left open goes on, then the traffic
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
    wait_sent();
    clocks(30);
    if (!run) begin
      wait_status_idle();
      set_run_quiet(1);
    end
    track_ready_percent = 80;
    mon_ready_percent = 80;
    random_events(urange(4, 6), 5, 0, 20);
    wait_drained(50);
  endtask

  task automatic test_flush_at(); /*verilator no_inline_task*/
    string name = "idle";
    int moment;
    int rounds = 8;
    void'($value$plusargs("moment=%s", name));
    void'($value$plusargs("rounds=%d", rounds));
    moment = moment_code(name);
    max_cycles = 200000 + 60000 * rounds;
    random_tables();
    if (moment == MOMENT_CHECK) share_layer0_superstrip();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 5), mode1(16'h0, 256), 8000);

    // The model learns which event took the bring-up commit from its
    // end-event word, which a flush could discard
    random_events(3, 5, 0, 20);
    wait_drained(50);
    for (int round = 0; round < rounds; round++) flush_at(moment, round);
  endtask

  // ------------------------------------------------------------------
  // Mode commits written while an event streams in. Each run changes one
  // field between two values, and the events are built so that the field
  // changes their roads, tracks or monitor words. The event being received
  // must keep the set it started with, and the commit must land exactly on
  // the event the specification names, checked by the generation of every
  // end-event word and by COMMIT. The model checks the words themselves.
  // ------------------------------------------------------------------
  localparam int COMMIT_NEXT = 0;
  localparam int COMMIT_TAG_NEXT = 1;
  localparam int COMMIT_TAG_LATER = 2;

  function automatic void mode_pair(string field, output bit [31:0] first0, output bit [31:0] first1,
                                    output bit [31:0] second0, output bit [31:0] second1, output bit spread,
                                    output bit several);
    first0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 0);
    first1 = mode1(16'h0, 256);
    second0 = first0;
    second1 = first1;
    spread = 0;
    several = 0;
    case (field)
      "layers": begin
        first0 = mode0(5, 8'h0, 1, 1, 1, 1, 16, 0);
        second0 = mode0(5, 8'h0, 0, 1, 1, 1, 16, 0);
      end
      "threshold": second0 = mode0(8, 8'h0, 1, 1, 1, 1, 16, 0);
      "required": second0 = mode0(6, 8'h81, 1, 1, 1, 1, 16, 0);
      "dont_care": begin
        second1 = mode1(16'hAAAA, 256);
        spread = 1;
      end
      "bitmap": second0 = mode0(6, 8'h0, 1, 0, 1, 1, 16, 0);
      "recovery": second0 = mode0(6, 8'h0, 1, 1, 0, 1, 16, 0);
      "comb_cap": begin
        second0 = mode0(6, 8'h0, 1, 1, 1, 1, 2, 0);
        several = 1;
      end
      "share": begin
        second0 = mode0(6, 8'h0, 1, 1, 1, 1, 16, 3);
        several = 1;
      end
      "hit_cap": second1 = mode1(16'h0, 10);
      "monitor": second0 = mode0(6, 8'h0, 1, 1, 1, 0, 16, 0);
      default: $fatal(1, "TEST FAILED: unknown mode field %s", field);
    endcase
  endfunction

  // Roads on eight, seven and six layers, with hits spread over the
  // don't-care bits or several per layer where the field needs them, and
  // enough noise that every lane pauses inside the event
  function automatic tak_event mode_event(bit [7:0] tag, bit spread, bit several);
    tak_event ev = new(tag);
    for (int p = 0; p < 10; p++) begin
      int address = urange(0, PATTERNS - 1);
      bit [7:0] mask = 8'hFF;
      int shape = urange(0, 3);
      if (shape >= 2) mask[urange(0, 7)] = 1'b0;
      if (shape == 3) mask[urange(0, 7)] = 1'b0;
      if (tables.pattern[address] != 0) gen.plant(ev, address, mask, 1, several ? 3 : 1, spread ? 16'hFFFF : 16'h0);
    end
    for (int l = 0; l < 8; l++) while (ev.hits[l].size() < 28) gen.add_noise(ev, l);
    ev.shuffle_hits();
    ev.pause_index = 14;
    ev.pause_gap = 160;
    return ev;
  endfunction

  task automatic check_generation(int mark, bit [7:0] tag, bit [7:0] expected, string what);
    bit [255:0] word;
    if (!find_end(mark, tag, word)) sb.error($sformatf("%s: no end-event word of event %0d", what, tag));
    else if (word[`TAK_EE_GEN] != expected)
      sb.error($sformatf("%s: event %0d ran with generation %0d, expected %0d", what, tag, word[`TAK_EE_GEN], expected));
  endtask

  task automatic test_mode_mid(); /*verilator no_inline_task*/
    string field = "threshold";
    bit [31:0] sets0[2];
    bit [31:0] sets1[2];
    bit spread;
    bit several;
    int rounds = 12;
    void'($value$plusargs("field=%s", field));
    void'($value$plusargs("rounds=%d", rounds));
    mode_pair(field, sets0[0], sets1[0], sets0[1], sets1[1], spread, several);
    max_cycles = 200000 + 40000 * rounds;
    random_tables();
    track_ready_percent = 85;
    mon_ready_percent = 85;
    bring_up(PATTERNS, sets0[0], sets1[0], 8000);
    random_events(2, 5, 0, 20);
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 3;
      int next = (round + 1) % 2;
      bit [7:0] current = next_tag;
      bit [7:0] taker = kind == COMMIT_TAG_LATER ? current + 8'd2 : current + 8'd1;
      bit [7:0] old_generation;
      bit [7:0] new_generation;
      bit [31:0] status;
      bit [31:0] value;
      int mark;
      wait_drained(50);
      reg_read(`TAK_R_STATUS, status);
      old_generation = status[15:8];
      mark = end_log.size();

      // m_track held now and then, so that the event before the boundary
      // is still in the fitter when the next one starts
      if (round % 2 == 1) track_hold = 1;
      send_next(mode_event(current, spread, several));
      while (!layers_reached(current, 14)) @(posedge clk);
      commit(sets0[next], sets1[next], kind != COMMIT_NEXT, taker);
      reg_read(`TAK_R_STATUS, status);
      new_generation = status[23:16];
      if (!status[1])
        sb.error($sformatf("%s round %0d: STATUS %08x, the commit is not pending while event %0d is received", field,
                           round, status, current));
      expect_reg(`TAK_R_ACT_MODE0, sets0[round % 2], 32'hFFFF_FFFF, "ACT_MODE0 while the event is received");
      expect_reg(`TAK_R_ACT_MODE1, sets1[round % 2], 32'hFFFF_FFFF, "ACT_MODE1 while the event is received");

      // Shadow writes while the commit waits change nothing that runs
      reg_write(`TAK_R_MODE0, random_mode0());
      reg_write(`TAK_R_MODE1, random_mode1());
      for (int e = 0; e < 3; e++) send_next(mode_event(next_tag, spread, several));
      if (round % 2 == 1) begin
        clocks(urange(300, 1200));
        track_hold = 0;
      end
      wait_drained(50);

      check_generation(mark, current, old_generation, $sformatf("%s round %0d", field, round));
      for (int e = 1; e <= 3; e++) begin
        bit [7:0] tag = current + 8'(e);
        bit early = kind == COMMIT_TAG_LATER && e == 1;
        check_generation(mark, tag, early ? old_generation : new_generation, $sformatf("%s round %0d", field, round));
      end
      reg_read(`TAK_R_COMMIT, value);
      if (!value[10] || value[31:24] != taker)
        sb.error($sformatf("%s round %0d: COMMIT %08x, expected the commit taken by event %0d", field, round, value,
                           taker));
      expect_reg(`TAK_R_ACT_MODE0, sets0[next], 32'hFFFF_FFFF, "ACT_MODE0 after the boundary");
      expect_reg(`TAK_R_ACT_MODE1, sets1[next], 32'hFFFF_FFFF, "ACT_MODE1 after the boundary");
      $display("%s round %0d: commit %0s written inside event %0d, taken by event %0d, generation %0d to %0d", field,
               round, kind == COMMIT_NEXT ? "untagged" : "by tag", current, taker, old_generation, new_generation);
    end
  endtask

  // ------------------------------------------------------------------
  // A commit placed around the start of an event. The block is idle, the
  // event's first words are presented on every lane in one cycle, and the
  // COMMIT write is taken from some cycles before that cycle to some cycles
  // after it, one offset per round, so that one offset meets the start
  // itself. Either that event or the next takes the commit. Every word
  // must match the set of the generation it carries, and the offset at
  // which the taker moves to the next event must be the same in every
  // round, because the start does not move.
  // ------------------------------------------------------------------
  task automatic test_mode_start(); /*verilator no_inline_task*/
    bit [31:0] sets0[2] = '{mode0(6, 8'h00, 1, 0, 0, 1, 16, 0), mode0(7, 8'h81, 1, 1, 1, 1, 2, 3)};
    bit [31:0] sets1[2] = '{mode1(16'h0, 256), mode1(16'hAAAA, 40)};
    int first_offset = -8;
    int last_offset = 10;
    int switch_offset[2] = '{1000, 1000};
    max_cycles = 400000;
    void'($value$plusargs("last_offset=%d", last_offset));
    random_tables();
    track_ready_percent = 90;
    mon_ready_percent = 90;
    bring_up(PATTERNS, sets0[0], sets1[0], 8000);
    random_events(2, 5, 0, 20);
    wait_drained(50);
    model_hit_delay = last_offset + 2;
    void'($value$plusargs("model_delay=%d", model_hit_delay));
    for (int round = 0; round < 2 * (last_offset - first_offset + 1); round++) begin
      int offset = first_offset + round / 2;
      int next = (round + 1) % 2;
      bit [7:0] current = next_tag;
      bit [7:0] old_generation;
      bit [7:0] new_generation;
      bit [7:0] taker;
      bit [31:0] status;
      bit [31:0] value;
      longint presented;
      int mark;
      int id;
      tak_event ev;
      wait_model_drained();
      reg_write(`TAK_R_MODE0, sets0[next]);
      reg_write(`TAK_R_MODE1, sets1[next]);
      reg_read(`TAK_R_STATUS, status);
      old_generation = status[15:8];
      new_generation = status[23:16] + 8'd1;
      mark = end_log.size();

      // The first words go out at the edge of cycle presented and are taken
      // at the next one. A write submitted at a falling edge is taken two
      // edges later when the slave is ready.
      presented = cycle + 40;
      ev = mode_event(current, 1, 1);
      ev.pause_index = -1;
      send_next(ev, presented);
      while (cycle < presented + offset - 1) @(negedge clk);
      id = axi_submit(1, `TAK_R_COMMIT, 32'h0);
      axi_wait(id);
      for (int e = 0; e < 2; e++) send_next(mode_event(next_tag, 1, 1));
      wait_model_drained();

      reg_read(`TAK_R_COMMIT, value);
      taker = value[31:24];
      if (!value[10] || (taker != current && taker != current + 8'd1)) begin
        sb.error($sformatf("offset %0d: COMMIT %08x, expected the commit taken by event %0d or %0d", offset, value,
                           current, current + 8'd1));
        continue;
      end
      check_generation(mark, current, taker == current ? new_generation : old_generation, $sformatf("offset %0d", offset));
      for (int e = 1; e <= 2; e++) check_generation(mark, current + 8'(e), new_generation, $sformatf("offset %0d", offset));
      expect_reg(`TAK_R_ACT_MODE0, sets0[next], 32'hFFFF_FFFF, "ACT_MODE0 after the commit");
      expect_reg(`TAK_R_ACT_MODE1, sets1[next], 32'hFFFF_FFFF, "ACT_MODE1 after the commit");
      $display("offset %0d: first words taken at cycle %0d, COMMIT taken at cycle %0d, event %0d took it", offset,
               presented + 1, axi_accept_cycle[id], taker);

      if (taker != current && offset < switch_offset[round % 2]) switch_offset[round % 2] = offset;
      if (taker == current && offset > switch_offset[round % 2])
        sb.error($sformatf("offset %0d: event %0d took the commit, while at offset %0d the next event did", offset,
                           current, switch_offset[round % 2]));
    end
    if (switch_offset[0] != switch_offset[1])
      sb.error($sformatf("the next event takes the commit from offset %0d in one direction and %0d in the other",
                         switch_offset[0], switch_offset[1]));
    wait_model_drained();
    model_hit_delay = 0;
  endtask

  // ------------------------------------------------------------------
  // Counter clears under traffic. The CTRL write is taken at a swept offset
  // from a burst of idle drops (run clear) or from a run of end-event words
  // let go by a held m_track (run set). Each round is judged by the cycles
  // measured: a word accepted in or after the cycle the clear takes effect
  // stays counted, and an end-event word stays counted when it was taken in
  // or after that cycle.
  // ------------------------------------------------------------------
  bit     clear_logging = 0;
  bit     clear_waiting = 0;
  longint clear_response = -1;
  longint clear_drop_cycles[$];
  longint clear_end_cycles[$];

  always @(posedge clk)
    if (rst_n && clear_logging) begin
      for (int l = 0; l < 8; l++) if (hit_valid[l] && s_hit_tready[l]) clear_drop_cycles.push_back(cycle);
      if (m_track_tvalid && track_ready && m_track_tlast && m_track_tdata[255]) clear_end_cycles.push_back(cycle);
      if (clear_waiting && s_axil_bvalid) begin
        clear_response = cycle;
        clear_waiting = 0;
      end
    end

  function automatic int clear_kept(ref longint cycles[$], input longint response);
    int kept = 0;
    foreach (cycles[i]) if (cycles[i] >= response) kept++;
    return kept;
  endfunction

  // Every counter against the model
  task automatic check_counters(string what);
    for (int k = 0; k < COUNTERS; k++)
      check_reg(12'(`TAK_R_COUNTER0 + 4 * k), 32'hFFFF_FFFF, $sformatf("%s: COUNTER%0d", what, k));
  endtask

  function automatic void clear_log_start();
    clear_drop_cycles.delete();
    clear_end_cycles.delete();
    clear_response = -1;
    clear_logging = 1;
  endfunction

  task automatic clear_start(bit [31:0] data, output int id);
    clear_waiting = 1;
    id = axi_submit(1, `TAK_R_CTRL, data);
  endtask

  task automatic clear_finish(string what, int id);
    axi_wait(id);
    while (clear_response < 0) @(posedge clk);
    if (clear_response != axi_accept_cycle[id] + 2)
      sb.error($sformatf("%s: CTRL write taken at cycle %0d, response raised at %0d", what, axi_accept_cycle[id],
                         clear_response));
  endtask

  // Idle drops on every lane, the clear swept from before the burst to
  // after it
  task automatic clear_at_drops(int rounds);
    int straddled = 0;
    wait_drained(50);
    set_run_quiet(0);
    wait_drained(50);
    for (int round = 0; round < rounds; round++) begin
      int offset = round - 6;
      int id;
      int kept;
      bit [31:0] value;
      longint presented;
      tak_event ev = new(next_tag);
      string what = $sformatf("drops round %0d", round);
      for (int l = 0; l < 8; l++) repeat (urange(14, 22)) gen.add_noise(ev, l);
      if (round % 2 == 1) begin
        ev.word_gap_percent = 20;
        ev.word_gap_max = 2;
      end
      ev.pause_index = -1;

      presented = cycle + 20;
      clear_log_start();
      send_next(ev, presented);
      while (cycle < presented + offset - 1) @(negedge clk);
      clear_start(32'h4, id);
      clear_finish(what, id);
      wait_sent();
      clocks(8);
      clear_logging = 0;

      kept = clear_kept(clear_drop_cycles, clear_response);
      if (kept > 0 && kept < clear_drop_cycles.size()) straddled++;
      if (clear_drop_cycles.size() == 0) begin
        sb.error($sformatf("%s: no word was taken", what));
        continue;
      end
      reg_read(12'(`TAK_R_COUNTER0 + 4 * 9), value);
      if (value != 32'(kept))
        sb.error($sformatf("%s: clear took effect at cycle %0d, %0d of %0d words taken from cycle %0d to %0d were taken in or after it, IDLE_DROPS %0d",
                           what, clear_response, kept, clear_drop_cycles.size(), clear_drop_cycles[0],
                           clear_drop_cycles[$], value));
      check_counters(what);
      $display("%s: clear at cycle %0d, burst from %0d to %0d, %0d of %0d drops kept", what, clear_response,
               clear_drop_cycles[0], clear_drop_cycles[$], kept, clear_drop_cycles.size());
    end
    if (straddled < 4)
      sb.error($sformatf("only %0d clears fell inside a burst of drops, so the boundary was not exercised", straddled));
    set_run_quiet(1);
  endtask

  // Small events with UPSTREAM and a few noise hits wait behind a held
  // m_track, which lets them go in one stretch. The clear is swept across
  // it, and the rounds must include a word taken in the cycle before the
  // clear (lost) and one taken in its cycle (kept).
  task automatic clear_at_ends(int rounds);
    int events = 6;
    int met = 0;
    int level = 0;
    bit [11:0] upstream_counter = 12'(`TAK_R_COUNTER0 + 4 * (10 + `TAK_F_UPSTREAM));
    track_ready_percent = 100;
    mon_ready_percent = 100;
    wait_drained(50);
    for (int round = 0; round < rounds; round++) begin
      int offset = round - 5;
      int id;
      int kept;
      bit [31:0] value;
      bit [31:0] flagged;
      string what = $sformatf("ends round %0d", round);

      track_hold = 1;
      for (int e = 0; e < events; e++) begin
        tak_event ev = new(next_tag);
        ev.upstream[urange(0, 7)] = 8'(urange(1, 255));
        for (int l = 0; l < 8; l++) repeat (urange(0, 3)) gen.add_noise(ev, l);
        send_next(ev);
      end
      wait_sent();
      while (!(m_track_tvalid && m_track_tdata[255])) @(posedge clk);
      clocks(300);

      wait_axi_idle();
      @(negedge clk);
      clear_log_start();
      if (offset < 0) begin
        clear_start(32'h5, id);
        repeat (-offset) @(negedge clk);
        track_hold = 0;
      end else begin
        track_hold = 0;
        repeat (offset) @(negedge clk);
        clear_start(32'h5, id);
      end
      clear_finish(what, id);
      wait_drained(50);
      clear_logging = 0;

      kept = clear_kept(clear_end_cycles, clear_response);
      foreach (clear_end_cycles[i]) begin
        if (clear_end_cycles[i] == clear_response - 1) met++;
        if (clear_end_cycles[i] == clear_response) level++;
      end
      if (clear_end_cycles.size() != events) begin
        sb.error($sformatf("%s: %0d end-event words taken, expected %0d", what, clear_end_cycles.size(), events));
        continue;
      end
      reg_read(`TAK_R_COUNTER0, value);
      reg_read(upstream_counter, flagged);
      if (value != 32'(kept) || flagged != 32'(kept))
        sb.error($sformatf("%s: clear took effect at cycle %0d, %0d of %0d end-event words taken from cycle %0d to %0d were taken in or after it, EVENTS %0d and FLAG_UPSTREAM %0d",
                           what, clear_response, kept, clear_end_cycles.size(), clear_end_cycles[0],
                           clear_end_cycles[$], value, flagged));
      check_counters(what);
      $display("%s: clear at cycle %0d, end-event words from %0d to %0d, %0d of %0d kept", what, clear_response,
               clear_end_cycles[0], clear_end_cycles[$], kept, clear_end_cycles.size());
    end
    $display("end-event words taken in the cycle before a clear in %0d rounds, in its cycle in %0d", met, level);
    if (met == 0 || level == 0)
      sb.error("no end-event word was taken in the cycle before a clear or in its cycle, so the rule was not exercised");
  endtask

  task automatic test_clear_at(); /*verilator no_inline_task*/
    string part = "both";
    int rounds = 0;
    void'($value$plusargs("part=%s", part));
    void'($value$plusargs("rounds=%d", rounds));
    max_cycles = 400000;
    random_tables();
    bring_up(PATTERNS, mode0(6, 8'h0, 1, 1, 1, 1, 16, 0), mode1(16'h0, 256), 8000);
    random_events(4, 4, 0, 20);
    wait_drained(50);
    if (part != "ends") clear_at_drops(rounds > 0 ? rounds : 36);
    if (part != "drops") clear_at_ends(rounds > 0 ? rounds : 14);
    random_events(4, 4, 0, 20);
  endtask

  function automatic bit reset_test(string name);
    case (name)
      "reset_at", "flush_at", "mode_mid", "mode_start", "clear_at": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_reset_test(string name);
    case (name)
      "reset_at": test_reset_at();
      "flush_at": test_flush_at();
      "mode_mid": test_mode_mid();
      "mode_start": test_mode_start();
      "clear_at": test_clear_at();
      default: $fatal(1, "TEST FAILED: unknown test %s", name);
    endcase
  endtask
