// Runs the formal harnesses and the concurrent form of their checkers in Verilator: random
// stimulus within each harness's assumptions for the FIFOs, the leaf, the pattern, the fired set
// at the leaf load and the chain merge, and two events in both contexts and a check through the
// bank and penc harness.
`include "tak_defs.vh"

module tb_formal_sim;

  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Unit harnesses
  logic         rst_n = 1'b0;
  logic         clear = 1'b0;
  logic         s_valid = 1'b0;
  logic         s_data = 1'b0;
  logic         m_ready = 1'b0;
  logic         pick = 1'b0;
  logic         push = 1'b0;
  logic         push_word = 1'b0;
  logic         pop = 1'b0;
  logic         load = 1'b0;
  logic         take = 1'b0;
  logic [ 15:0] fired = '0;
  logic [127:0] bitmaps = '0;
  logic         wr_en = 1'b0;
  logic [143:0] payload = '0;
  logic [  7:0] hit_valid = '0;
  logic         init = 1'b0;
  logic         ctx = 1'b0;
  logic         rd_ctx = 1'b0;
  logic [  3:0] threshold = '0;
  logic [  7:0] required = '0;
  logic [  7:0] active = '0;
  logic         kill_set = 1'b0;

  tak_fifo_fv #(
      .WIDTH  (1),
      .DEPTH  (5),
      .COUNT_W(3)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_data (s_data),
      .m_ready(m_ready),
      .pick   (pick)
  );

  tak_ingress_fifo_fv u_ingress_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_word(push_word),
      .pop      (pop),
      .pick     (pick)
  );

  tak_bank_leaf_fv u_leaf (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .load   (load),
      .take   (take),
      .fired  (fired),
      .bitmaps(bitmaps)
  );

  tak_bank_pattern_fv u_pattern (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .payload  (payload),
      .hit_valid(hit_valid),
      .init     (init),
      .ctx      (ctx),
      .rd_ctx   (rd_ctx),
      .threshold(threshold),
      .required (required),
      .active   (active),
      .kill_set (kill_set)
  );

  initial begin
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      #1;
      rst_n   = ($urandom % 500) != 0;
      clear   = ($urandom % 200) == 0;
      pick    = ($urandom % 8) == 0;
      s_valid = 1'($urandom);
      s_data  = 1'($urandom);
      m_ready = 1'($urandom);

      // Pops only of a valid head, pushes only within the depth
      pop = u_ingress_fifo.head_valid && ($urandom % 3 != 0);
      push = 1'($urandom) && (u_ingress_fifo.u_chk.held_reg + 1 - 5'(pop) <= 8);
      push_word = 1'($urandom);

      // Takes only of a valid candidate, never with a load
      load = ($urandom % 20) == 0;
      fired = 16'($urandom);
      bitmaps = {$urandom, $urandom, $urandom, $urandom};
      take = !load && u_leaf.cand_valid && 1'($urandom);

      // Two-bit superstrips, so that hits match often
      wr_en = ($urandom % 30) == 0;
      payload = 144'({$urandom, $urandom, $urandom, $urandom, $urandom});
      for (int l = 0; l < 8; l++) payload[16*l+2+:14] = '0;
      hit_valid = 8'($urandom);
      init = ($urandom % 10) == 0;
      ctx = 1'($urandom);
      rd_ctx = 1'($urandom);
      threshold = 4'($urandom);
      required = ($urandom % 4 == 0) ? 8'($urandom) : 8'd0;
      active = ($urandom % 2 == 1) ? 8'hFF : 8'h3F;
      kill_set = ($urandom % 4) == 0;
    end
    $display("tb_formal_sim: %0d cycles, no assertion failed", CYCLES);
    $finish;
  end

  // Bank and penc harness
  logic        bank_rst_n = 1'b0;
  logic        sm_valid_in = 1'b0;
  logic [ 1:0] sm_kind_in = '0;
  logic [ 7:0] sm_lane_valid_in = '0;
  logic [ 1:0] hdr_tag = '0;
  logic        check_go = 1'b0;
  logic [ 7:0] check_mask = '0;
  logic        pat_wr_en = 1'b0;
  logic [ 5:0] pat_wr_where = '0;
  logic [31:0] pat_wr_fields = '0;

  tak_bank_fv u_bank (
      .clk             (clk),
      .rst_n           (bank_rst_n),
      .dp_flush_next   (1'b0),
      .sm_valid_in     (sm_valid_in),
      .sm_kind_in      (sm_kind_in),
      .sm_lane_valid_in(sm_lane_valid_in),
      .sm_ss_in        (16'd0),
      .hdr_tag         (hdr_tag),
      .hdr_eight       (1'b1),
      .hdr_threshold   (4'd1),
      .hdr_required    (8'd0),
      .hdr_dcw         (16'd0),
      .check_go        (check_go),
      .check_mask      (check_mask),
      .check_ss        (16'd0),
      .pat_wr_en       (pat_wr_en),
      .pat_wr_where    (pat_wr_where),
      .pat_wr_fields   (pat_wr_fields),
      .pe_ready        (1'b1),
      .given_set       (16'd0)
  );

  task automatic bank_step();
    @(posedge clk);
    #1;
  endtask

  task automatic bank_event(input logic [1:0] tag);
    sm_valid_in = 1'b1;
    sm_kind_in  = `TAK_K_HDR;
    hdr_tag     = tag;
    bank_step();
    sm_kind_in       = `TAK_K_DATA;
    sm_lane_valid_in = 8'hFF;
    bank_step();
    sm_kind_in       = `TAK_K_TRL;
    sm_lane_valid_in = 8'h00;
    bank_step();
    sm_valid_in = 1'b0;
  endtask

  // Counted out of reset only, because the outputs are random until the first edge
  int roads;
  always @(posedge clk) begin
    if (bank_rst_n && u_bank.pe_valid && u_bank.pe_kind == `TAK_K_DATA) roads <= roads + 1;
    if (bank_rst_n && u_bank.chk_valid) roads <= roads + 1;
  end

  initial begin
    roads = 0;
    bank_step();
    bank_rst_n = 1'b1;
    bank_step();
    pat_wr_en = 1'b1;
    pat_wr_where = 6'd3;
    pat_wr_fields = 32'h4;
    bank_step();
    pat_wr_where = 6'd5;
    bank_step();
    pat_wr_en = 1'b0;
    bank_event(2'd0);
    bank_event(2'd1);
    repeat (20) bank_step();
    bank_event(2'd2);
    repeat (40) bank_step();
    check_go   = 1'b1;
    check_mask = 8'h01;
    bank_step();
    check_go = 1'b0;
    repeat (30) bank_step();
    if (roads != 8) $fatal(1, "tb_formal_sim: %0d roads from the bank, expected 8", roads);
  end

  // Fired-set harness: random events, checks, pattern writes, PE stalls, flushes and resets
  // within the harness's assumptions
  logic        fired_rst_n = 1'b0;
  logic        fired_flush = 1'b0;
  logic        fired_sm_valid = 1'b0;
  logic [ 1:0] fired_sm_kind = '0;
  logic [ 7:0] fired_lane_valid = '0;
  logic [15:0] fired_ss = '0;
  logic        fired_eight = 1'b0;
  logic [ 3:0] fired_threshold = '0;
  logic [ 7:0] fired_required = '0;
  logic [15:0] fired_dcw = '0;
  logic        fired_check_go = 1'b0;
  logic [ 7:0] fired_check_mask = '0;
  logic [15:0] fired_check_ss = '0;
  logic        fired_wr_en = 1'b0;
  logic [ 5:0] fired_wr_where = '0;
  logic [31:0] fired_wr_fields = '0;
  logic        fired_pe_ready = 1'b0;

  tak_bank_fired_fv u_fired (
      .clk             (clk),
      .rst_n           (fired_rst_n),
      .dp_flush_next   (fired_flush),
      .sm_valid_in     (fired_sm_valid),
      .sm_kind_in      (fired_sm_kind),
      .sm_lane_valid_in(fired_lane_valid),
      .sm_ss_in        (fired_ss),
      .hdr_eight       (fired_eight),
      .hdr_threshold   (fired_threshold),
      .hdr_required    (fired_required),
      .hdr_dcw         (fired_dcw),
      .check_go        (fired_check_go),
      .check_mask      (fired_check_mask),
      .check_ss        (fired_check_ss),
      .pat_wr_en       (fired_wr_en),
      .pat_wr_where    (fired_wr_where),
      .pat_wr_fields   (fired_wr_fields),
      .pe_ready        (fired_pe_ready)
  );

  int fired_loads[2];
  always @(posedge clk) begin
    if (u_fired.group_load && u_fired.running && u_fired.group_fired != '0)
      fired_loads[u_fired.rd_ctx] <= fired_loads[u_fired.rd_ctx] + 1;
  end

  initial begin
    fired_loads = '{0, 0};
    repeat (2) @(posedge clk);
    repeat (CYCLES - 10) begin
      @(posedge clk);
      #1;
      fired_rst_n = ($urandom % 3000) != 0;
      fired_flush = ($urandom % 1500) == 0;
      fired_pe_ready = ($urandom % 4) != 0;
      fired_sm_valid = 1'b0;
      fired_check_go = 1'b0;
      fired_wr_en = 1'b0;
      fired_ss = 16'($urandom);
      fired_check_ss = 16'($urandom);
      fired_eight = 1'($urandom);
      fired_threshold = 4'($urandom % 4);
      fired_required = ($urandom % 4 == 0) ? 8'($urandom & 32'h0F) : 8'd0;
      fired_dcw = 16'($urandom);
      fired_check_mask = 8'($urandom);
      fired_lane_valid = 8'($urandom);
      fired_wr_where = ($urandom % 4 == 0) ? 6'($urandom) : 6'($urandom % 16);
      fired_wr_fields = $urandom;

      // Headers into a free context, then hits and the trailer; checks and pattern writes
      // only between events
      if (fired_rst_n && !u_fired.dp_flush) begin
        if (!u_fired.check_busy) begin
          if (!u_fired.open_reg && !u_fired.busy_reg[u_fired.next_ctx_reg] && ($urandom % 6 == 0)) begin
            fired_sm_valid = 1'b1;
            fired_sm_kind  = `TAK_K_HDR;
          end else if (u_fired.open_reg && ($urandom % 2 == 0)) begin
            fired_sm_valid = 1'b1;
            fired_sm_kind  = ($urandom % 4 == 0) ? `TAK_K_TRL : `TAK_K_DATA;
          end
        end
        if (!fired_sm_valid && ($urandom % 20 == 0)) fired_check_go = 1'b1;
        if (!fired_sm_valid && !fired_check_go && u_fired.load_ok_reg && !u_fired.check_busy &&
            ($urandom % 2 == 0))
          fired_wr_en = 1'b1;
      end
    end

    // Idle inputs for the last cycles, so that a held header or write breaks no assumption
    @(posedge clk);
    #1;
    fired_sm_valid = 1'b0;
    fired_check_go = 1'b0;
    fired_wr_en = 1'b0;
    if (fired_loads[0] == 0 || fired_loads[1] == 0)
      $fatal(1, "tb_formal_sim: fired-set harness loaded %0d and %0d contexts with fired patterns",
             fired_loads[0], fired_loads[1]);
  end

  // Self-test harness: runs over random ranges of a random copy with upsets, aborts, record
  // reads and check-pattern roads while the engine is idle, within the harness's assumptions
  logic        st_rst_n = 1'b0;
  logic        st_flush = 1'b0;
  logic        st_run_set = 1'b0;
  logic        st_start_allow = 1'b0;
  logic        st_next_ctx = 1'b0;
  logic        st_ctrl_write = 1'b0;
  logic [31:0] st_write_data = '0;
  logic [ 3:0] st_write_strobe = '0;
  logic        st_record_pop = 1'b0;
  logic        st_wr_en = 1'b0;
  logic [ 3:0] st_wr_addr = '0;
  logic [31:0] st_wr_fields = '0;
  logic        st_upset = 1'b0;
  logic        st_upset_zero = 1'b0;
  logic [ 3:0] st_upset_bit = '0;
  logic        st_road_go = 1'b0;
  logic        st_done_go = 1'b0;
  logic        st_other_valid = 1'b0;
  logic [11:0] st_other_road = '0;
  logic        st_other_done = 1'b0;

  tak_selftest_fv u_selftest (
      .clk          (clk),
      .rst_n        (st_rst_n),
      .dp_flush_next(st_flush),
      .run_set      (st_run_set),
      .start_allow  (st_start_allow),
      .next_ctx     (st_next_ctx),
      .ctrl_write   (st_ctrl_write),
      .write_data   (st_write_data),
      .write_strobe (st_write_strobe),
      .record_pop   (st_record_pop),
      .pat_wr_en    (st_wr_en),
      .pat_wr_addr  (st_wr_addr),
      .pat_wr_fields(st_wr_fields),
      .upset_write  (st_upset),
      .upset_zero   (st_upset_zero),
      .upset_bit    (st_upset_bit),
      .road_go      (st_road_go),
      .done_go      (st_done_go),
      .other_valid  (st_other_valid),
      .other_road   (st_other_road),
      .other_done   (st_other_done)
  );

  int st_commits;
  int st_records;
  int st_done_runs;
  always @(posedge clk) begin
    if (st_rst_n && u_selftest.commit) st_commits <= st_commits + 1;
    if (st_rst_n && (u_selftest.record1 || u_selftest.record2)) st_records <= st_records + 1;
    if (st_rst_n && u_selftest.busy_prev_reg && !u_selftest.busy && u_selftest.status_value[17])
      st_done_runs <= st_done_runs + 1;
  end

  initial begin
    st_commits = 0;
    st_records = 0;
    st_done_runs = 0;
    @(posedge clk);
    #1 st_rst_n = 1'b1;
    repeat (CYCLES - 10) begin
      @(posedge clk);
      #1;
      st_rst_n = ($urandom % 5000) != 0;
      st_flush = ($urandom % 400) == 0;
      st_run_set = ($urandom % 400) == 0;
      st_next_ctx = 1'($urandom);
      st_record_pop = ($urandom % 4) == 0;
      st_road_go = ($urandom % 3) != 0;
      st_done_go = ($urandom % 3) != 0;
      st_other_valid = ($urandom % 8) == 0;
      st_other_road = 12'($urandom);
      st_other_done = ($urandom % 16) == 0;

      // Copy words with few superstrip values, so that duplicates and extra roads are common,
      // and pattern writes and starts only while the engine is idle
      st_wr_en = !u_selftest.busy && ($urandom % 3) == 0;
      st_wr_addr = 4'($urandom);
      st_wr_fields = ($urandom % 4 == 0) ? 32'd0 : ($urandom % 2 == 0) ? 32'h5 : 32'($urandom) & 32'h0000_0F0F;
      st_upset = ($urandom % 8) == 0;
      st_upset_zero = 1'($urandom);
      st_upset_bit = 4'($urandom);
      st_start_allow = !u_selftest.busy && ($urandom % 2) == 0;
      st_ctrl_write = ($urandom % 12) == 0;
      st_write_strobe = ($urandom % 4 == 0) ? 4'($urandom) : 4'hF;
      st_write_data = {1'b1, 2'd0, 13'(1 + $urandom % 16), 4'd0, 12'($urandom % 16)};
    end
    @(posedge clk);
    #1;
    st_wr_en = 1'b0;
    st_start_allow = 1'b0;
    if (st_done_runs < 10 || st_records < 10 || st_commits < 100)
      $fatal(1, "tb_formal_sim: self-test harness ran %0d runs to done, %0d commits, %0d records",
             st_done_runs, st_commits, st_records);
    $display("tb_formal_sim: self-test harness ran %0d runs to done, %0d commits, %0d records",
             st_done_runs, st_commits, st_records);
  end

  // Chain merge harness: a local stream of random events, and an upstream chip that sends the
  // frames of the same events with faults, skipped and repeated frames, and quiet spells that
  // run into the timeout, within the harness's assumptions
  logic        chain_rst_n = 1'b0;
  logic        chain_flush = 1'b0;
  logic        chain_flushing = 1'b0;
  logic        chain_run = 1'b0;
  logic        chain_run_start = 1'b0;
  logic        chain_start_due = 1'b0;
  logic        chain_active_up = 1'b0;
  logic [19:0] chain_timeout = '0;
  logic        chain_empty = 1'b1;
  logic        chain_local_valid = 1'b0;
  logic [31:0] chain_local_data = '0;
  logic        chain_local_up = 1'b0;
  logic [31:0] chain_up_data = '0;
  logic        chain_up_last = 1'b0;
  logic        chain_up_valid = 1'b0;
  logic        chain_mon_ready = 1'b0;
  logic        chain_pick_local = 1'b0;
  logic        chain_pick_up = 1'b0;
  logic        chain_pick_out = 1'b0;
  logic        chain_pick_second = 1'b0;

  tak_chain_fv u_chain (
      .clk           (clk),
      .rst_n         (chain_rst_n),
      .dp_flush_next  (chain_flush),
      .flush_busy_next(chain_flushing),
      .run_next       (chain_run),
      .run_start     (chain_run_start),
      .active_up     (chain_active_up),
      .timeout       (chain_timeout),
      .level_clear   (1'b0),
      .datapath_empty(chain_empty),
      .local_valid   (chain_local_valid),
      .local_data    (chain_local_data),
      .local_up      (chain_local_up),
      .s_chain_tdata (chain_up_data),
      .s_chain_tlast (chain_up_last),
      .s_chain_tvalid(chain_up_valid),
      .m_mon_tready  (chain_mon_ready),
      .pick_local    (chain_pick_local),
      .pick_up       (chain_pick_up),
      .pick_out      (chain_pick_out),
      .pick_second   (chain_pick_second)
  );

  // Monitor word with a tag of 0 to 3 and even parity, or odd parity when bad is set
  function automatic logic [31:0] chain_word(logic [1:0] kind, logic [1:0] tag, logic follows,
                                             logic [31:0] payload, logic bad);
    logic [31:0] word = payload;
    word[31:29] = {kind, 1'b0};
    if (kind == `TAK_MON_T_END) begin
      word[`TAK_ME_TAG] = {6'd0, tag};
    end else begin
      word[`TAK_MR_TAG] = {6'd0, tag};
      if (kind == `TAK_MON_T_ROAD) word[`TAK_MR_BITMAP_FOLLOWS] = follows;
    end
    word[`TAK_MON_PARITY] = ^word ^ bad;
    return word;
  endfunction

  // Tags of the local events as they start, for the upstream chip to follow
  int chain_tags[$];
  logic [1:0] chain_next_tag = 2'd0;
  always @(posedge clk) begin
    if (u_chain.event_start) begin
      chain_tags.push_back(int'(u_chain.local_tag));
      chain_next_tag <= chain_next_tag + (($urandom % 10 == 0) ? 2'd2 : 2'd1);
    end
  end

  int chain_events;
  int chain_fires;
  int chain_rejoins;
  always @(posedge clk) begin
    if (u_chain.mon_end && u_chain.mon_local_reg && u_chain.mon_up_reg) chain_events <= chain_events + 1;
    if (chain_rst_n && u_chain.fire) chain_fires <= chain_fires + 1;
    if (chain_rst_n && u_chain.lost_prev_reg && !u_chain.lost && !u_chain.dp_flush) chain_rejoins <= chain_rejoins + 1;
  end

  initial begin
    logic [1:0] frame_tag;
    int roads_left;
    int roads_sent;
    int quiet;
    bit in_frame;
    bit bitmap_due;
    bit hold;
    chain_events = 0;
    chain_fires = 0;
    chain_rejoins = 0;
    frame_tag = 2'd0;
    roads_left = 0;
    roads_sent = 0;
    quiet = 0;
    in_frame = 1'b0;
    bitmap_due = 1'b0;
    @(posedge clk);
    #1 chain_rst_n = 1'b1;
    repeat (CYCLES - 10) begin
      hold = chain_up_valid && !u_chain.s_chain_tready;
      @(posedge clk);
      #1;
      chain_rst_n = ($urandom % 4000) != 0;

      // Next values of the flush and run as tak_csr gives them, a cycle ahead of the copies. The
      // run_start pulse follows a cycle after run_next, when the copy of run rises.
      chain_run_start = chain_start_due;
      chain_start_due = 1'b0;
      if (!chain_rst_n || !u_chain.rst_n_prev_reg) begin
        chain_flush = 1'b0;
        chain_flushing = 1'b0;
      end else if (!u_chain.flushing) begin
        chain_flush = ($urandom % 1500) == 0;
        chain_flushing = chain_flush;
      end else begin
        chain_flush = 1'b0;
        chain_flushing = u_chain.flush_busy || ($urandom % 3 == 0);
      end
      if ($urandom % 3000 == 0) begin
        chain_run = !chain_run;
        chain_start_due = chain_run;
      end
      if ($urandom % 5000 == 0) chain_active_up = !chain_active_up;
      else if ($urandom % 500 == 0) chain_active_up = 1'b1;
      if ($urandom % 200 == 0) chain_timeout = 20'($urandom % 64);
      chain_empty = 1'($urandom);
      chain_mon_ready = ($urandom % 4) != 0;
      chain_pick_local = ($urandom % 16) == 0;
      chain_pick_up = ($urandom % 8) == 0;
      chain_pick_out = ($urandom % 4) == 0;
      chain_pick_second = 1'($urandom);

      // Local words follow the stream state of the harness, so every word is a legal next one
      chain_local_valid = ($urandom % 10) < 7;
      if (u_chain.stream_bitmap_reg) begin
        chain_local_data = chain_word(`TAK_MON_T_BITMAP, u_chain.stream_tag_reg[1:0], 1'b0, $urandom, 1'b0);
        chain_local_up = u_chain.stream_up_reg;
      end else if (u_chain.stream_open_reg && ($urandom % 4 != 0)) begin
        chain_local_data = chain_word(`TAK_MON_T_ROAD, u_chain.stream_tag_reg[1:0], 1'($urandom % 3 == 0),
                                      $urandom, 1'b0);
        chain_local_up = u_chain.stream_up_reg;
      end else if (u_chain.stream_open_reg) begin
        chain_local_data = chain_word(`TAK_MON_T_END, u_chain.stream_tag_reg[1:0], 1'b0,
                                      $urandom & (($urandom % 8 == 0) ? 32'h007F_FF00 : 32'h001F_FF00), 1'b0);
        chain_local_up = u_chain.stream_up_reg;
      end else begin
        chain_local_data = ($urandom % 6 != 0) ?
            chain_word(`TAK_MON_T_ROAD, chain_next_tag, 1'($urandom % 3 == 0), $urandom, 1'b0) :
            chain_word(`TAK_MON_T_END, chain_next_tag, 1'b0, $urandom & 32'h001F_FF00, 1'b0);
        chain_local_up = ($urandom % 10) != 0;
      end

      // Upstream chip: the frames of the local events, held until accepted. A frame is now and
      // then skipped or sent twice, and a word has a wrong tag or bad parity.
      if (!hold) begin
        chain_up_valid = 1'b0;
        chain_up_last = 1'b0;
        if (quiet > 0) begin
          quiet = quiet - 1;
        end else if ($urandom % 800 == 0) begin
          quiet = 20 + $urandom % 150;
        end else if ($urandom % 5 != 0) begin
          chain_up_valid = 1'b1;
          if (!in_frame && chain_tags.size() != 0) begin
            frame_tag = 2'(chain_tags.pop_front());
            if ($urandom % 25 == 0 && chain_tags.size() != 0) frame_tag = 2'(chain_tags.pop_front());
            else if ($urandom % 25 == 0) chain_tags.push_front(int'(frame_tag));
            in_frame = 1'b1;
            roads_left = $urandom % 4;
            roads_sent = 0;
          end
          if (!in_frame) begin
            chain_up_valid = ($urandom % 40) == 0;
            chain_up_data = chain_word(2'($urandom), 2'($urandom), 1'($urandom), $urandom, 1'($urandom));
            chain_up_last = 1'($urandom);
          end else if (bitmap_due) begin
            chain_up_data = chain_word(`TAK_MON_T_BITMAP, frame_tag + 2'(($urandom % 30) == 0), 1'b0,
                                       $urandom, 1'($urandom % 50 == 0));
            bitmap_due = 1'b0;
          end else if (roads_left > 0) begin
            chain_up_data = chain_word(`TAK_MON_T_ROAD, frame_tag + 2'(($urandom % 40) == 0), 1'($urandom),
                                       $urandom, 1'($urandom % 50 == 0));
            bitmap_due = chain_up_data[`TAK_MR_BITMAP_FOLLOWS];
            roads_left = roads_left - 1;
            roads_sent = roads_sent + 1;
          end else begin
            chain_up_data = chain_word(`TAK_MON_T_END, frame_tag + 2'(($urandom % 30) == 0), 1'b0,
                                       {8'd0, 3'($urandom), ($urandom % 20 == 0) ? 13'($urandom % 4) : 13'(roads_sent),
                                        8'd0}, 1'($urandom % 50 == 0));
            chain_up_last = 1'b1;
            in_frame = 1'b0;
          end
        end
      end
    end
    @(posedge clk);
    #1;
    chain_local_valid = 1'b0;
    chain_up_valid = 1'b0;
    chain_flush = 1'b0;
    if (chain_events < 500 || chain_fires < 5 || chain_rejoins < 2)
      $fatal(1, "tb_formal_sim: chain harness merged %0d events with words of both chips, %0d timeouts, %0d rejoins",
             chain_events, chain_fires, chain_rejoins);
    $display("tb_formal_sim: chain harness merged %0d events with words of both chips, %0d timeouts, %0d rejoins",
             chain_events, chain_fires, chain_rejoins);
  end

endmodule
