// Two one-bank tak_top chips in a chain, each checked against its own model chip
`include "tak_defs.vh"

module tb_tak_chain;
  import tak_tb_pkg::*;

  // As in tb_tak_top, the run tasks and the busiest helpers carry no_inline_task so that each
  // becomes a C++ function of its own, and IMPURE is off because they use testbench variables.
  // verilator lint_off IMPURE

`include "tak_model_dpi.svh"

  parameter int NUM_BANKS = 1;
  parameter int BANK_PATTERNS = 512;
  localparam int CHIPS = 2;
  localparam int PATTERNS = NUM_BANKS * BANK_PATTERNS;
  localparam int CHAIN_COUNTERS = `TAK_COUNTERS;

  // Clock, cycle count, watchdog
  logic   clk = 1'b0;
  logic   rst_n[CHIPS] = '{1'b0, 1'b0};
  longint cycle = 0;
  longint max_cycles = 400000;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk)
    if (cycle >= max_cycles)
      $fatal(1, "TEST FAILED: watchdog at %0d cycles (%0s, %0d hit words queued, %0d words on the link, AXI states %0d %0d)",
             cycle, model_state(), queued_words(), link_queue.size(), axi_state[0], axi_state[1]);

  // ------------------------------------------------------------------
  // Ports of both chips
  // ------------------------------------------------------------------
  logic [255:0] s_hit_tdata;
  logic [63:0]  s_hit_tuser;
  logic [7:0]   s_hit_tlast;
  logic [7:0]   s_hit_tvalid    [CHIPS];
  logic [7:0]   s_hit_tready    [CHIPS];
  logic [255:0] m_track_tdata   [CHIPS];
  logic         m_track_tlast   [CHIPS];
  logic         m_track_tvalid  [CHIPS];
  logic         m_track_tready  [CHIPS];
  logic [31:0]  m_mon_tdata     [CHIPS];
  logic         m_mon_tlast     [CHIPS];
  logic         m_mon_tvalid    [CHIPS];
  logic         m_mon_tready    [CHIPS];
  logic [31:0]  s_chain_tdata   [CHIPS];
  logic         s_chain_tlast   [CHIPS];
  logic         s_chain_tvalid  [CHIPS];
  logic         s_chain_tready  [CHIPS];
  logic [63:0]  s_load_tdata    [CHIPS];
  logic         s_load_tlast    [CHIPS];
  logic         s_load_tvalid   [CHIPS];
  logic         s_load_tready   [CHIPS];
  logic [11:0]  s_axil_awaddr   [CHIPS];
  logic         s_axil_awvalid  [CHIPS];
  logic         s_axil_awready  [CHIPS];
  logic [31:0]  s_axil_wdata    [CHIPS];
  logic         s_axil_wvalid   [CHIPS];
  logic         s_axil_wready   [CHIPS];
  logic [1:0]   s_axil_bresp    [CHIPS];
  logic         s_axil_bvalid   [CHIPS];
  logic [11:0]  s_axil_araddr   [CHIPS];
  logic         s_axil_arvalid  [CHIPS];
  logic         s_axil_arready  [CHIPS];
  logic [31:0]  s_axil_rdata    [CHIPS];
  logic [1:0]   s_axil_rresp    [CHIPS];
  logic         s_axil_rvalid   [CHIPS];
  logic         irq             [CHIPS];

  for (genvar c = 0; c < CHIPS; c++) begin : chip
    tak_top #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
    ) dut (
      .clk(clk),
      .rst_n(rst_n[c]),
      .s_hit_tdata(s_hit_tdata),
      .s_hit_tuser(s_hit_tuser),
      .s_hit_tlast(s_hit_tlast),
      .s_hit_tvalid(s_hit_tvalid[c]),
      .s_hit_tready(s_hit_tready[c]),
      .m_track_tdata(m_track_tdata[c]),
      .m_track_tlast(m_track_tlast[c]),
      .m_track_tvalid(m_track_tvalid[c]),
      .m_track_tready(m_track_tready[c]),
      .m_mon_tdata(m_mon_tdata[c]),
      .m_mon_tlast(m_mon_tlast[c]),
      .m_mon_tvalid(m_mon_tvalid[c]),
      .m_mon_tready(m_mon_tready[c]),
      .s_chain_tdata(s_chain_tdata[c]),
      .s_chain_tlast(s_chain_tlast[c]),
      .s_chain_tvalid(s_chain_tvalid[c]),
      .s_chain_tready(s_chain_tready[c]),
      .s_load_tdata(s_load_tdata[c]),
      .s_load_tlast(s_load_tlast[c]),
      .s_load_tvalid(s_load_tvalid[c]),
      .s_load_tready(s_load_tready[c]),
      .s_axil_awaddr(s_axil_awaddr[c]),
      .s_axil_awvalid(s_axil_awvalid[c]),
      .s_axil_awready(s_axil_awready[c]),
      .s_axil_wdata(s_axil_wdata[c]),
      .s_axil_wstrb(4'hF),
      .s_axil_wvalid(s_axil_wvalid[c]),
      .s_axil_wready(s_axil_wready[c]),
      .s_axil_bresp(s_axil_bresp[c]),
      .s_axil_bvalid(s_axil_bvalid[c]),
      .s_axil_bready(1'b1),
      .s_axil_araddr(s_axil_araddr[c]),
      .s_axil_arvalid(s_axil_arvalid[c]),
      .s_axil_arready(s_axil_arready[c]),
      .s_axil_rdata(s_axil_rdata[c]),
      .s_axil_rresp(s_axil_rresp[c]),
      .s_axil_rvalid(s_axil_rvalid[c]),
      .s_axil_rready(1'b1),
      .irq(irq[c])
    );
  end

  tak_tables     tables         [CHIPS];
  tak_event_gen  gen            [CHIPS];
  tak_scoreboard sb             [CHIPS];
  string         test_name;
  int            seed = 1;
  bit            verbose = 0;
  bit            model_ready = 0;
  int            chip_id        [CHIPS] = '{3, 9};
  bit [15:0]     chip_ids       [CHIPS];

  // Every model call acts on the chip selected last
  function automatic void use_chip(int c);
    tak_model_chip(c);
  endfunction

  function automatic string model_state();
    string text = "";
    for (int c = 0; c < CHIPS; c++) begin
      use_chip(c);
      text = {text, $sformatf("%schip %0d: %0d m_track and %0d m_mon words expected", c > 0 ? ", " : "", c,
                              tak_model_track_avail(), tak_model_mon_avail())};
    end
    return text;
  endfunction

  function automatic bit [31:0] monitor_parity(bit [31:0] word);
    word[`TAK_MON_PARITY] = 1'b0;
    word[`TAK_MON_PARITY] = ^word;
    return word;
  endfunction

  function automatic void error(string message);
    sb[0].error(message);
  endfunction

  function automatic int errors();
    return sb[0].errors + sb[1].errors;
  endfunction

  // ------------------------------------------------------------------
  // s_hit: one source for both chips. A word stays presented until every
  // chip out of reset has taken it, and each chip sees it once.
  // ------------------------------------------------------------------
  hit_item_t hit_queue[8][$];
  bit [31:0] hit_data[8];
  bit [7:0]  hit_tag[8];
  bit        hit_last[8];
  bit        hit_valid[8];
  bit        hit_taken[CHIPS][8];
  int        hit_idle[8];
  bit        hit_hold = 0;
  int        lane_budget[8] = '{default: -1};
  bit        lane_in_event[8];

  for (genvar l = 0; l < 8; l++) begin : lane
    assign s_hit_tdata[32 * l +: 32] = hit_data[l];
    assign s_hit_tuser[8 * l +: 8] = hit_tag[l];
    assign s_hit_tlast[l] = hit_last[l];
    for (genvar c = 0; c < CHIPS; c++) begin : port
      assign s_hit_tvalid[c][l] = hit_valid[l] && !hit_taken[c][l] && rst_n[c];
    end

    always @(posedge clk) begin
      bit done;
      done = 1;
      for (int c = 0; c < CHIPS; c++) begin
        bit taken;
        taken = hit_taken[c][l] || !rst_n[c] || (s_hit_tvalid[c][l] && s_hit_tready[c][l]);
        done &= taken;
        hit_taken[c][l] <= taken;
      end
      if (!hit_valid[l] || done) begin
        if (hit_valid[l]) hit_idle[l] = 0;
        else hit_idle[l] = hit_idle[l] + 1;
        if (hit_valid[l]) lane_in_event[l] = !hit_last[l];
        if (hit_queue[l].size() > 0 && !hit_hold && lane_budget[l] != 0 &&
            hit_idle[l] >= hit_queue[l][0].gap && cycle >= hit_queue[l][0].not_before) begin
          hit_item_t item;
          item = hit_queue[l].pop_front();
          if (lane_budget[l] > 0) lane_budget[l] = lane_budget[l] - 1;
          hit_valid[l] <= 1'b1;
          hit_data[l] <= item.data;
          hit_tag[l] <= item.tag;
          hit_last[l] <= item.last;
        end else hit_valid[l] <= 1'b0;
        for (int c = 0; c < CHIPS; c++) hit_taken[c][l] <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // The link from chip 0's m_mon to chip 1's s_chain. Each word waits at
  // least link_delay cycles, the link holds at most link_capacity words,
  // and either side can be stalled.
  // ------------------------------------------------------------------
  typedef struct {
    bit [31:0] data;
    bit        last;
    longint    due;
  } link_word_t;

  link_word_t link_queue[$];
  int         link_capacity = 2;
  int         link_delay = 0;
  int         link_ready_percent = 100;
  int         link_gap_percent = 0;
  bit         link_block = 0;
  bit         link_hold = 0;
  bit         link_in_ready = 1'b0;
  bit [31:0]  link_data;
  bit         link_last;
  bit         link_valid = 1'b0;
  longint     link_words = 0;

  assign m_mon_tready[0] = link_in_ready;
  assign s_chain_tdata[1] = link_data;
  assign s_chain_tlast[1] = link_last;
  assign s_chain_tvalid[1] = link_valid;

  // Chip 0 has no upstream, and its s_chain only takes words a run offers
  bit [31:0] head_data = 0;
  bit        head_last = 0;
  bit        head_valid = 0;

  assign s_chain_tdata[0] = head_data;
  assign s_chain_tlast[0] = head_last;
  assign s_chain_tvalid[0] = head_valid;

  always @(posedge clk) begin
    if (m_mon_tvalid[0] && link_in_ready && rst_n[0]) begin
      link_word_t word;
      word.data = m_mon_tdata[0];
      word.last = m_mon_tlast[0];
      word.due = cycle + link_delay;
      link_queue.push_back(word);
      link_words++;
    end
    if (!link_valid || s_chain_tready[1]) begin
      if (link_queue.size() > 0 && !link_hold && link_queue[0].due <= cycle && !chance(link_gap_percent)) begin
        link_word_t word;
        word = link_queue.pop_front();
        link_valid <= 1'b1;
        link_data <= word.data;
        link_last <= word.last;
      end else link_valid <= 1'b0;
    end
    link_in_ready <= !link_block && link_queue.size() < link_capacity && chance(link_ready_percent);
  end

  // ------------------------------------------------------------------
  // s_load drivers
  // ------------------------------------------------------------------
  load_beat_t load_queue[CHIPS][$];
  bit [63:0]  load_data[CHIPS];
  bit         load_last[CHIPS];
  bit         load_valid[CHIPS];
  int         load_idle[CHIPS];

  for (genvar c = 0; c < CHIPS; c++) begin : loader
    assign s_load_tdata[c] = load_data[c];
    assign s_load_tlast[c] = load_last[c];
    assign s_load_tvalid[c] = load_valid[c];

    always @(posedge clk) begin
      if (!load_valid[c] || s_load_tready[c]) begin
        if (load_valid[c]) load_idle[c] = 0;
        else load_idle[c] = load_idle[c] + 1;
        if (load_queue[c].size() > 0 && load_idle[c] >= load_queue[c][0].gap) begin
          load_beat_t beat;
          beat = load_queue[c].pop_front();
          load_valid[c] <= 1'b1;
          load_data[c] <= beat.data;
          load_last[c] <= beat.last;
        end else load_valid[c] <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // AXI4-Lite masters and output sinks
  // ------------------------------------------------------------------
  typedef struct {
    bit        write;
    bit [11:0] address;
    bit [31:0] data;
    int        id;
  } axi_request_t;

  typedef enum int {AXI_IDLE, AXI_WRITE, AXI_WRITE_RESP, AXI_READ, AXI_READ_DATA} axi_state_t;

  axi_request_t axi_queue[CHIPS][$];
  axi_request_t axi_current[CHIPS];
  axi_state_t   axi_state[CHIPS] = '{AXI_IDLE, AXI_IDLE};
  bit           axi_aw_done[CHIPS];
  bit           axi_w_done[CHIPS];
  bit           axi_awvalid[CHIPS];
  bit           axi_wvalid[CHIPS];
  bit           axi_arvalid[CHIPS];
  bit [11:0]    axi_awaddr[CHIPS];
  bit [11:0]    axi_araddr[CHIPS];
  bit [31:0]    axi_wdata[CHIPS];
  bit [31:0]    axi_result[int];
  longint       axi_accept_cycle[int];
  int           axi_next_id = 0;
  int           axi_busy_cycles[CHIPS];
  int           axi_limit = 2000;

  for (genvar c = 0; c < CHIPS; c++) begin : master
    assign s_axil_awaddr[c] = axi_awaddr[c];
    assign s_axil_awvalid[c] = axi_awvalid[c];
    assign s_axil_wdata[c] = axi_wdata[c];
    assign s_axil_wvalid[c] = axi_wvalid[c];
    assign s_axil_araddr[c] = axi_araddr[c];
    assign s_axil_arvalid[c] = axi_arvalid[c];
  end

  bit     track_ready[CHIPS];
  bit     mon_ready = 1'b0;
  int     track_ready_percent[CHIPS] = '{100, 100};
  int     mon_ready_percent = 100;
  int     boundary_stall_percent = 0;
  int     boundary_stall_min = 0;
  int     boundary_stall_max = 0;
  int     track_stall_left[CHIPS];
  int     mon_stall_left = 0;
  bit     mon_hold = 0;
  bit     track_hold[CHIPS];
  bit     track_pending[CHIPS];
  bit [255:0] track_pending_data[CHIPS];
  bit     track_pending_last[CHIPS];
  bit     mon_pending[CHIPS];
  bit [31:0] mon_pending_data[CHIPS];
  bit     mon_pending_last[CHIPS];

  assign m_track_tready[0] = track_ready[0];
  assign m_track_tready[1] = track_ready[1];
  assign m_mon_tready[1] = mon_ready;

  // ------------------------------------------------------------------
  // Testbench view of each chip
  // ------------------------------------------------------------------
  bit [31:0] shadow0[CHIPS];
  bit [31:0] shadow1[CHIPS];
  bit        tb_run[CHIPS];
  bit        flush_exact[CHIPS];
  bit        write_deferred[CHIPS];
  bit        clear_deferred[CHIPS];
  bit        run_deferred[CHIPS];
  bit [31:0] run_data[CHIPS];
  bit [31:0] deferred_data[CHIPS];
  bit        commit_open[CHIPS];

  int        reset_request[CHIPS];
  int        reset_left[CHIPS];
  longint    reset_release_cycle[CHIPS];
  bit        powered = 0;

  longint    track_open_words[CHIPS];
  bit [7:0]  track_open_tag[CHIPS];
  longint    mon_open_words[CHIPS];
  longint    mon_open_roads[CHIPS];
  bit [7:0]  mon_open_tag[CHIPS];

  // Framing of each m_mon stream, judged without the model: every word of
  // a frame names the tag of the end-event word that closes it, and that
  // word counts the road words of the frame
  bit [31:0] frame_words[CHIPS][$];
  longint    mon_ends[CHIPS];
  longint    merged_faults[5];
  longint    merged_flushed = 0;
  longint    merged_chain_errors = 0;
  longint    upstream_roads_seen = 0;
  longint    local_roads_seen = 0;
  longint    link_flushed_ends = 0;
  int        mon_errors;

  // Latency on chip 1, from the last word of a tag taken on s_hit to its
  // end-event word on m_track
  longint    tag_last_input[CHIPS][256];
  longint    latencies[$];
  bit        count_backpressure = 0;
  longint    hit_backpressure[CHIPS];
  longint    chain_backpressure = 0;
  longint    chain_accepted = 0;
  int        chain_open_words = 0;
  longint    chain_first_accept[CHIPS];

  function automatic void note_write(int c, bit [11:0] address, bit [31:0] data);
    use_chip(c);
    if (verbose) $display("cycle %0d: chip %0d write %03x = %08x", cycle, c, address, data);
    tak_model_reg_write({20'h0, address}, data);
    case (address & 12'hFFC)
      `TAK_R_CTRL: begin
        tb_run[c] = data[0];
        if (data[1] && verbose)
          $display("cycle %0d: chip %0d flush with m_track %0s and m_mon %0s", cycle, c,
                   m_track_tvalid[c] ? "holding a beat" : "empty", m_mon_tvalid[c] ? "holding a beat" : "empty");
        if (data[1] && flush_exact[c]) tak_model_flush_held(int'(m_track_tvalid[c]), int'(m_mon_tvalid[c]));
        else if (data[1]) begin
          tak_model_flush();
          sb[c].enter_skip(track_open_words[c], track_open_tag[c], mon_open_words[c], mon_open_roads[c],
                           mon_open_tag[c]);
        end
      end
      `TAK_R_STICKY: sb[c].sticky_ignore &= ~data;
      `TAK_R_COMMIT: sb[c].note_commit(cycle, data, shadow0[c]);
      `TAK_R_MODE0: shadow0[c] = data;
      `TAK_R_MODE1: shadow1[c] = data;
      default: ;
    endcase
  endfunction

  // A CTRL write takes effect in the cycle its write response is raised,
  // so the model gets it then: the clear and run ahead of the words of that
  // cycle, the flush after them. Other writes reach the model at the
  // handshake.
  function automatic void accept_write(int c, bit [11:0] address, bit [31:0] data);
    if ((address & 12'hFFC) == `TAK_R_CTRL && data[2]) begin
      clear_deferred[c] = 1;
      data[2] = 1'b0;
    end
    if ((address & 12'hFFC) == `TAK_R_CTRL && data[1]) begin
      write_deferred[c] = 1;
      deferred_data[c] = data;
    end else if ((address & 12'hFFC) == `TAK_R_CTRL) begin
      run_deferred[c] = 1;
      run_data[c] = data;
    end else note_write(c, address, data);
  endfunction

  function automatic void port_reset_state(int c);
    use_chip(c);
    tak_model_init(NUM_BANKS, BANK_PATTERNS);
    sb[c].port_reset();
    shadow0[c] = `TAK_M0_RESET;
    shadow1[c] = `TAK_M1_RESET;
    tb_run[c] = 0;
    commit_open[c] = 0;
    track_open_words[c] = 0;
    mon_open_words[c] = 0;
    mon_open_roads[c] = 0;
    frame_words[c].delete();
    chain_first_accept[c] = -1;
    if (c == 1) chain_open_words = 0;
  endfunction

  // ------------------------------------------------------------------
  // Monitor framing, independent of the model
  // ------------------------------------------------------------------
  function automatic void frame_word(int c, bit [31:0] w, bit last); /*verilator no_inline_task*/
    bit [7:0] tag;
    bit [15:0] ids = chip_ids[c] | (c == 1 ? chip_ids[0] : 16'h0);
    int roads = 0;
    if (^w) error($sformatf("cycle %0d: chip %0d m_mon word %08x with odd parity", cycle, c, w));
    if (w[31:30] == 2'd3) error($sformatf("cycle %0d: chip %0d m_mon word %08x of kind 3", cycle, c, w));
    if (last != (w[31:30] == 2'd2)) error($sformatf("cycle %0d: chip %0d m_mon tlast %0d on %08x", cycle, c, last, w));
    if (w[31:30] == 2'd0 && !ids[w[`TAK_MR_CHIP]])
      error($sformatf("cycle %0d: chip %0d m_mon road word %08x names chip %0d", cycle, c, w, w[`TAK_MR_CHIP]));
    if (!last) begin
      frame_words[c].push_back(w);
      return;
    end

    tag = w[`TAK_ME_TAG];
    foreach (frame_words[c][i]) begin
      bit [31:0] word = frame_words[c][i];
      bit [7:0] word_tag = word[31:30] == 2'd0 ? word[`TAK_MR_TAG] : word[`TAK_MB_TAG];
      if (word_tag != tag)
        error($sformatf("cycle %0d: chip %0d m_mon word %08x of tag %0d in the frame closed by tag %0d", cycle, c, word,
                        word_tag, tag));
      if (word[31:30] == 2'd0) roads++;
      if (word[31:30] == 2'd0 && word[`TAK_MR_BITMAP_FOLLOWS] &&
          (i + 1 >= frame_words[c].size() || frame_words[c][i + 1][31:30] != 2'd1))
        error($sformatf("cycle %0d: chip %0d m_mon road word %08x announces a bitmap word that does not follow", cycle, c,
                        word));
      if (word[31:30] == 2'd1 && (i == 0 || frame_words[c][i - 1][31:30] != 2'd0 ||
                                  !frame_words[c][i - 1][`TAK_MR_BITMAP_FOLLOWS]))
        error($sformatf("cycle %0d: chip %0d m_mon bitmap word %08x without its road word", cycle, c, word));
      if (c == 1 && word[31:30] == 2'd0) begin
        if (chip_ids[0][word[`TAK_MR_CHIP]]) upstream_roads_seen++;
        else local_roads_seen++;
      end
    end
    if (roads != int'(w[`TAK_ME_ROADS]) && !(roads > 13'h1FFF && w[`TAK_ME_ROADS] == 13'h1FFF))
      error($sformatf("cycle %0d: chip %0d m_mon end-event word %08x counts %0d roads, the frame has %0d", cycle, c, w,
                      w[`TAK_ME_ROADS], roads));
    if (c == 1) begin
      for (int f = 0; f < 5; f++) if (w[24 + f]) merged_faults[f]++;
      if (w[`TAK_ME_FLUSHED]) merged_flushed++;
      if (w[`TAK_ME_CHAIN_ERROR]) merged_chain_errors++;
      if (w[`TAK_ME_FAULTS] != 0 && !w[`TAK_ME_CHAIN_ERROR])
        error($sformatf("cycle %0d: chip 1 merged end-event word %08x with faults and no chain error", cycle, w));
    end
    mon_ends[c]++;
    frame_words[c].delete();
  endfunction

  // ------------------------------------------------------------------
  // Central sampling: every handshake of the cycle that just ended goes to
  // the model of its chip here, chip 0 first, in a fixed order per chip
  // ------------------------------------------------------------------
  always @(posedge clk) begin
    if (!powered) begin
      rst_n[0] <= 1'b0;
      rst_n[1] <= 1'b0;
      if (model_ready && reset_request[0] > 0 && reset_request[1] > 0) begin
        powered = 1;
        for (int c = 0; c < CHIPS; c++) begin
          port_reset_state(c);
          reset_left[c] = reset_request[c];
          reset_request[c] = 0;
        end
      end
    end else begin
      tak_model_cycle(cycle);
      for (int c = 0; c < CHIPS; c++) begin
        use_chip(c);

        // Counter clear and run of the cycle, ahead of the words they judge
        if (!rst_n[c]) begin
          clear_deferred[c] = 0;
          run_deferred[c] = 0;
          write_deferred[c] = 0;
        end
        if (rst_n[c] && clear_deferred[c] && s_axil_bvalid[c]) begin
          clear_deferred[c] = 0;
          tak_model_counter_clear();
          sb[c].counters_valid = 1;
        end
        if (rst_n[c] && run_deferred[c] && s_axil_bvalid[c]) begin
          run_deferred[c] = 0;
          note_write(c, `TAK_R_CTRL, run_data[c]);
        end

        // Hits
        for (int l = 0; l < 8; l++) begin
          if (s_hit_tvalid[c][l] && s_hit_tready[c][l] && rst_n[c]) begin
            tak_model_hit(l, hit_data[l], int'(hit_tag[l]), int'(hit_last[l]));
            if (sb[c].first_in[hit_tag[l]] < 0) sb[c].first_in[hit_tag[l]] = cycle;
            for (int k = 1; k <= 4; k++)
              if (sb[c].first_in[8'(hit_tag[l] - k)] < 0) sb[c].first_in[8'(hit_tag[l] - k)] = cycle;
            if (hit_last[l] && tag_last_input[c][hit_tag[l]] < cycle) tag_last_input[c][hit_tag[l]] = cycle;
            if (sb[c].skip) sb[c].leave_skip();
          end
          if (s_hit_tvalid[c][l] && !s_hit_tready[c][l] && rst_n[c] && count_backpressure) hit_backpressure[c]++;
        end

        // Upstream words
        if (s_chain_tvalid[c] && s_chain_tready[c] && rst_n[c]) begin
          tak_model_chain_word(s_chain_tdata[c], int'(s_chain_tlast[c]), cycle);
          if (chain_first_accept[c] < 0) chain_first_accept[c] = cycle;
          if (c == 0) head_valid <= 1'b0;
          else begin
            chain_accepted++;
            chain_open_words = s_chain_tlast[c] ? 0 : chain_open_words + 1;
          end
        end
        if (c == 1 && s_chain_tvalid[c] && !s_chain_tready[c] && rst_n[c] && count_backpressure) chain_backpressure++;

        // Load beats
        if (load_valid[c] && s_load_tready[c] && rst_n[c]) tak_model_load_beat(load_data[c], int'(load_last[c]));

        // AXI4-Lite. A request presented during the reset stays presented,
        // one that was half taken is abandoned.
        if (!rst_n[c] && (axi_state[c] == AXI_WRITE_RESP || axi_state[c] == AXI_READ_DATA ||
                          (axi_state[c] == AXI_WRITE && (axi_aw_done[c] || axi_w_done[c])))) begin
          axi_result[axi_current[c].id] = 0;
          axi_awvalid[c] <= 1'b0;
          axi_wvalid[c] <= 1'b0;
          axi_arvalid[c] <= 1'b0;
          axi_state[c] = AXI_IDLE;
        end
        if (rst_n[c] && s_axil_bvalid[c] && axi_state[c] != AXI_WRITE_RESP)
          error($sformatf("cycle %0d: chip %0d bvalid without a write", cycle, c));
        if (rst_n[c] && s_axil_rvalid[c] && axi_state[c] != AXI_READ_DATA)
          error($sformatf("cycle %0d: chip %0d rvalid without a read", cycle, c));
        if (rst_n[c] && write_deferred[c] && s_axil_bvalid[c]) begin
          write_deferred[c] = 0;
          note_write(c, `TAK_R_CTRL, deferred_data[c]);
        end
        case (axi_state[c])
          AXI_IDLE:
            if (axi_queue[c].size() > 0) begin
              axi_current[c] = axi_queue[c].pop_front();
              if (axi_current[c].write) begin
                axi_awvalid[c] <= 1'b1;
                axi_wvalid[c] <= 1'b1;
                axi_awaddr[c] <= axi_current[c].address;
                axi_wdata[c] <= axi_current[c].data;
                axi_aw_done[c] = 0;
                axi_w_done[c] = 0;
                axi_state[c] = AXI_WRITE;
              end else begin
                axi_arvalid[c] <= 1'b1;
                axi_araddr[c] <= axi_current[c].address;
                axi_state[c] = AXI_READ;
              end
            end
          AXI_WRITE:
            if (rst_n[c]) begin
              if (axi_awvalid[c] && s_axil_awready[c]) begin
                axi_awvalid[c] <= 1'b0;
                axi_aw_done[c] = 1;
              end
              if (axi_wvalid[c] && s_axil_wready[c]) begin
                axi_wvalid[c] <= 1'b0;
                axi_w_done[c] = 1;
              end
              if (axi_aw_done[c] && axi_w_done[c]) begin
                axi_accept_cycle[axi_current[c].id] = cycle;
                accept_write(c, axi_current[c].address, axi_current[c].data);
                axi_state[c] = AXI_WRITE_RESP;
              end
            end
          AXI_WRITE_RESP:
            if (rst_n[c] && s_axil_bvalid[c]) begin
              if (s_axil_bresp[c] != 2'b00)
                error($sformatf("chip %0d bresp %0d at %03x", c, s_axil_bresp[c], axi_current[c].address));
              axi_result[axi_current[c].id] = 0;
              axi_state[c] = AXI_IDLE;
            end
          AXI_READ:
            if (rst_n[c] && axi_arvalid[c] && s_axil_arready[c]) begin
              axi_arvalid[c] <= 1'b0;
              axi_accept_cycle[axi_current[c].id] = cycle;
              axi_state[c] = AXI_READ_DATA;
            end
          AXI_READ_DATA:
            if (rst_n[c] && s_axil_rvalid[c]) begin
              if (s_axil_rresp[c] != 2'b00)
                error($sformatf("chip %0d rresp %0d at %03x", c, s_axil_rresp[c], axi_current[c].address));
              axi_result[axi_current[c].id] = s_axil_rdata[c];
              axi_state[c] = AXI_IDLE;
            end
          default: ;
        endcase
        if (axi_state[c] == AXI_IDLE || !rst_n[c]) axi_busy_cycles[c] = 0;
        else axi_busy_cycles[c]++;
        if (axi_busy_cycles[c] > axi_limit)
          $fatal(1, "TEST FAILED: chip %0d AXI4-Lite access at %03x without a response for %0d cycles", c,
                 axi_current[c].address, axi_limit);

        // m_track: a stalled beat holds, then the scoreboard
        if (rst_n[c] && track_pending[c] && (!m_track_tvalid[c] || m_track_tdata[c] !== track_pending_data[c] ||
                                             m_track_tlast[c] !== track_pending_last[c]))
          error($sformatf("cycle %0d: chip %0d m_track beat changed or dropped while stalled", cycle, c));
        track_pending[c] = rst_n[c] && m_track_tvalid[c] && !m_track_tready[c];
        track_pending_data[c] = m_track_tdata[c];
        track_pending_last[c] = m_track_tlast[c];
        if (rst_n[c] && m_track_tvalid[c] && m_track_tready[c]) begin
          bit [255:0] w;
          bit [7:0] tag;
          w = m_track_tdata[c];
          tag = w[255] ? w[`TAK_EE_TAG] : w[`TAK_TK_TAG];
          if (sb[c].first_out[tag] < 0) sb[c].first_out[tag] = cycle;
          sb[c].track_word(w, m_track_tlast[c], cycle);
          if (c == 1 && m_track_tlast[c] && w[255]) latencies.push_back(cycle - tag_last_input[c][tag]);
          if (m_track_tlast[c]) track_open_words[c] = 0;
          else begin
            track_open_words[c]++;
            track_open_tag[c] = tag;
          end
        end

        // m_mon: chip 0's words are checked here and go on to the link
        if (rst_n[c] && mon_pending[c] && (!m_mon_tvalid[c] || m_mon_tdata[c] !== mon_pending_data[c] ||
                                           m_mon_tlast[c] !== mon_pending_last[c]))
          error($sformatf("cycle %0d: chip %0d m_mon beat changed or dropped while stalled", cycle, c));
        mon_pending[c] = rst_n[c] && m_mon_tvalid[c] && !m_mon_tready[c];
        mon_pending_data[c] = m_mon_tdata[c];
        mon_pending_last[c] = m_mon_tlast[c];
        if (rst_n[c] && m_mon_tvalid[c] && m_mon_tready[c]) begin
          bit [31:0] w;
          w = m_mon_tdata[c];
          if (w[31:30] != 2'd1) begin
            bit [7:0] tag;
            tag = w[31:30] == 2'd0 ? w[`TAK_MR_TAG] : w[`TAK_ME_TAG];
            if (sb[c].first_out[tag] < 0) sb[c].first_out[tag] = cycle;
          end
          frame_word(c, w, m_mon_tlast[c]);
          mon_errors = sb[c].errors;
          sb[c].mon_word(w, m_mon_tlast[c], cycle);
          if (sb[c].errors > mon_errors && tak_model_chain_message() != "")
            $display("  chip %0d model: %s", c, tak_model_chain_message());
          if (c == 0 && m_mon_tlast[c] && w[`TAK_ME_FLUSHED]) link_flushed_ends++;
          if (m_mon_tlast[c]) begin
            mon_open_words[c] = 0;
            mon_open_roads[c] = 0;
          end else begin
            mon_open_words[c]++;
            if (w[31:30] == 2'd0) begin
              mon_open_roads[c]++;
              mon_open_tag[c] = w[`TAK_MR_TAG];
            end
          end
          if (c == 1 && m_mon_tlast[c] && chance(boundary_stall_percent))
            mon_stall_left = urange(boundary_stall_min, boundary_stall_max);
        end

        // Sink readiness for the next cycle
        if (track_hold[c]) track_ready[c] <= 1'b0;
        else if (track_stall_left[c] > 0) begin
          track_stall_left[c]--;
          track_ready[c] <= 1'b0;
        end else if (m_track_tvalid[c] && m_track_tlast[c] && !track_pending[c] && chance(boundary_stall_percent)) begin
          track_stall_left[c] = urange(boundary_stall_min, boundary_stall_max);
          track_ready[c] <= 1'b0;
        end else track_ready[c] <= chance(track_ready_percent[c]);
        if (c == 1) begin
          if (mon_hold) mon_ready <= 1'b0;
          else if (mon_stall_left > 0) begin
            mon_stall_left--;
            mon_ready <= 1'b0;
          end else mon_ready <= chance(mon_ready_percent);
        end

        // Port reset requests
        if (reset_left[c] > 0) begin
          reset_left[c]--;
          if (reset_left[c] == 0) begin
            rst_n[c] <= 1'b1;
            reset_release_cycle[c] = cycle + 1;
          end
        end else if (reset_request[c] > 0) begin
          rst_n[c] <= 1'b0;
          port_reset_state(c);
          reset_left[c] = reset_request[c];
          reset_request[c] = 0;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int axi_submit(int c, bit write, bit [11:0] address, bit [31:0] data);
    axi_request_t request;
    request.write = write;
    request.address = address;
    request.data = data;
    request.id = axi_next_id++;
    axi_queue[c].push_back(request);
    return request.id;
  endfunction

  task automatic axi_wait(int id);
    while (!axi_result.exists(id)) @(posedge clk);
  endtask

  task automatic wait_axi_idle(int c);
    while (axi_queue[c].size() > 0 || axi_state[c] != AXI_IDLE) @(posedge clk);
  endtask

  task automatic reg_write(int c, bit [11:0] address, bit [31:0] data); /*verilator no_inline_task*/
    int id = axi_submit(c, 1, address, data);
    axi_wait(id);
  endtask

  task automatic reg_read(int c, bit [11:0] address, output bit [31:0] data); /*verilator no_inline_task*/
    int id = axi_submit(c, 0, address, 0);
    axi_wait(id);
    data = axi_result[id];
  endtask

  task automatic expect_reg(int c, bit [11:0] address, bit [31:0] expected, bit [31:0] mask,
                            string name); /*verilator no_inline_task*/
    bit [31:0] value;
    reg_read(c, address, value);
    if ((value & mask) != (expected & mask))
      error($sformatf("chip %0d %s reads %08x, expected %08x (mask %08x)", c, name, value, expected, mask));
  endtask

  // A register read against the model's value
  task automatic check_reg(int c, bit [11:0] address, bit [31:0] mask, string name); /*verilator no_inline_task*/
    bit [31:0] value;
    int unsigned expected;
    reg_read(c, address, value);
    use_chip(c);
    if (tak_model_reg_check({20'h0, address}, value, mask, expected) == 0)
      error($sformatf("chip %0d %s reads %08x, model %08x (mask %08x)", c, name, value, expected, mask));
  endtask

  task automatic port_reset(int c, int length);
    reset_request[c] = length;
    while (reset_request[c] != 0 || reset_left[c] != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Both chips leave the first reset together
  task automatic power_up(int length);
    reset_request = '{length, length};
    while (!powered || reset_left[0] != 0 || reset_left[1] != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic load(int c, load_beat_t beats[$]); /*verilator no_inline_task*/
    foreach (beats[i]) load_queue[c].push_back(beats[i]);
    while (load_queue[c].size() > 0 || load_valid[c]) @(posedge clk);
  endtask

  task automatic load_tables(int c); /*verilator no_inline_task*/
    load_beat_t beats[$];
    tables[c].pack_all(beats, PATTERNS);
    load(c, beats);
  endtask

  task automatic wait_status(int c, int bit_index, bit value);
    bit [31:0] status;
    do reg_read(c, `TAK_R_STATUS, status); while (status[bit_index] != value);
  endtask

  // A commit while another is pending would replace it, so the earlier one
  // must have been taken first
  task automatic commit(int c, bit [31:0] m0, bit [31:0] m1, bit by_tag, bit [7:0] tag); /*verilator no_inline_task*/
    if (commit_open[c]) wait_status(c, 1, 0);
    reg_write(c, `TAK_R_MODE0, m0);
    reg_write(c, `TAK_R_MODE1, m1);
    reg_write(c, `TAK_R_COMMIT, {23'h0, by_tag, tag});
    commit_open[c] = 1;
  endtask

  // The IDs of the two chips never meet, so that a road word on chip 1's
  // m_mon tells which chip found it
  function automatic bit [31:0] chain_setting(int c, bit upstream, bit downstream);
    chip_ids[c][chip_id[c]] = 1'b1;
    return {22'h0, downstream, upstream, 4'h0, 4'(chip_id[c])};
  endfunction

  // Hold the hit streams while a run bit changes, so that no word meets the
  // write, then send the rest of every open event before anything else
  task automatic set_run_quiet(int c, bit run); /*verilator no_inline_task*/
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    reg_write(c, `TAK_R_CTRL, {31'h0, run});
    clocks(2);
    deliver_tails();
  endtask

  // Layers inside an event first send the rest of it up to its tlast, and
  // the other layers wait until they have. Those words are dropped at a
  // joining port and counted in the next event started, so no layer may
  // start an event before they are gone.
  task automatic deliver_tails();
    for (int l = 0; l < 8; l++) begin
      bit mid_event = hit_valid[l] ? !hit_last[l] : lane_in_event[l];
      lane_budget[l] = 0;
      if (mid_event) begin
        lane_budget[l] = hit_queue[l].size();
        foreach (hit_queue[l][i])
          if (hit_queue[l][i].last) begin
            lane_budget[l] = i + 1;
            break;
          end
      end
    end
    hit_hold = 0;
    while (lane_budget.or() != 0 || hit_valid.or() != 0) @(posedge clk);
    clocks(30);
    lane_budget = '{default: -1};
  endtask

  function automatic int queued_words();
    int most = 0;
    for (int l = 0; l < 8; l++) if (hit_queue[l].size() > most) most = hit_queue[l].size();
    return most;
  endfunction

  // The first word of a layer's event is delayed from now, later words from
  // the one before
  task automatic send(tak_event ev, longint not_before = 0); /*verilator no_inline_task*/
    for (int c = 0; c < CHIPS; c++) begin
      sb[c].first_in[ev.tag] = -1;
      sb[c].first_out[ev.tag] = -1;
    end
    for (int l = 0; l < 8; l++) begin
      int n = ev.hits[l].size();
      for (int h = 0; h <= n; h++) begin
        hit_item_t item;
        int gap;
        item.tag = ev.tag;
        item.last = (h == n);
        item.data = (h == n) ? ev.end_word(l) : ev.hits[l][h];
        if (h == n) gap = ev.end_gap[l];
        else if (h == ev.pause_index) gap = ev.pause_gap;
        else gap = chance(ev.word_gap_percent) ? urange(1, ev.word_gap_max) : 0;
        if (h == 0) begin
          gap += ev.start_gap[l];
          item.not_before = (not_before > cycle + gap) ? not_before : cycle + gap;
          item.gap = 0;
        end else begin
          item.not_before = 0;
          item.gap = gap;
        end
        hit_queue[l].push_back(item);
      end
    end
    if (verbose) $display("cycle %0d: event %0d queued, %0d hits", cycle, ev.tag, ev.hit_count());
  endtask

  task automatic wait_sent();
    while (queued_words() > 0 || hit_valid.or() != 0) @(posedge clk);
  endtask

  function automatic bit chip_drained(int c);
    use_chip(c);
    return sb[c].drained();
  endfunction

  function automatic bit drained();
    return chip_drained(0) && chip_drained(1) && link_queue.size() == 0 && !link_valid;
  endfunction

  // Every expected word seen, then a quiet interval for extra words
  task automatic wait_drained(int quiet = 300); /*verilator no_inline_task*/
    wait_sent();
    clocks(4);
    while (!drained()) @(posedge clk);
    clocks(quiet);
    if (!drained()) error("the models produced words after the outputs were drained");
  endtask

  // ------------------------------------------------------------------
  // Tables and events. Both chips share the module tables and constants,
  // and each has a bank of its own.
  // ------------------------------------------------------------------
  // Whole-array copies are written as loops, because Verilator unrolls them
  function automatic void share_tables(); /*verilator no_inline_task*/
    tables[1].modules_per_layer = tables[0].modules_per_layer;
    for (int i = 0; i < 2048; i++) begin
      tables[1].module_entry[i] = tables[0].module_entry[i];
      tables[1].module_loaded[i] = tables[0].module_loaded[i];
    end
    for (int i = 0; i < 256; i++) tables[1].cset[i] = tables[0].cset[i];
    tables[1].sectors_used = tables[0].sectors_used;
  endfunction

  function automatic void chain_tables(int overlap); /*verilator no_inline_task*/
    tables[0].random_modules(16, 4000);
    tables[0].random_bank(PATTERNS, 5, 30, 25);
    tables[0].random_sectors(PATTERNS, 8);
    tables[0].random_csets(8, 11);
    share_tables();
    tables[1].random_bank(PATTERNS, 5, 30, 25);
    tables[1].random_sectors(PATTERNS, 8);
    for (int i = 0; i < overlap; i++) tables[1].pattern[urange(0, PATTERNS - 1)] = tables[0].pattern[urange(0, PATTERNS - 1)];
  endfunction

  function automatic tak_event chain_event(bit [7:0] tag, int planted0, int planted1, bit [15:0] dcw0,
                                           bit [15:0] dcw1); /*verilator no_inline_task*/
    tak_event ev = gen[0].random_event(tag, planted0, dcw0);
    for (int p = 0; p < planted1; p++) begin
      int address = urange(0, PATTERNS - 1);
      bit [7:0] mask = 8'hFF;
      if (chance(30)) mask[urange(0, 7)] = 1'b0;
      if (tables[1].pattern[address] != 0) gen[1].plant(ev, address, mask, 1, chance(30) ? 3 : 1, dcw1);
    end
    ev.shuffle_hits();
    return ev;
  endfunction

  // Reset, identity, reset values of the chain registers, tables, modes and
  // chain setting. Run is left to the caller, which picks the order.
  task automatic configure(int c, bit [31:0] m0, bit [31:0] m1, int timeout, bit [31:0] chain,
                           int chain_timeout); /*verilator no_inline_task*/
    expect_reg(c, `TAK_R_ID, `TAK_ID_VALUE, 32'hFFFF_FFFF, "ID");
    check_reg(c, `TAK_R_CHAIN, 32'hFFFF_FFFF, "CHAIN after reset");
    check_reg(c, `TAK_R_CHAIN_TIMEOUT, 32'hFFFF_FFFF, "CHAIN_TIMEOUT after reset");
    check_reg(c, `TAK_R_CHAIN_STATUS, 32'hFFFF_FFFF, "CHAIN_STATUS after reset");
    check_reg(c, `TAK_R_CHAIN_LEVEL, 32'hFFFF_FFFF, "CHAIN_LEVEL after reset");
    wait_status(c, 6, 0);
    load_tables(c);
    reg_write(c, `TAK_R_TIMEOUT, timeout);
    reg_write(c, `TAK_R_CHAIN_TIMEOUT, chain_timeout);
    reg_write(c, `TAK_R_CHAIN, chain);
    commit(c, m0, m1, 0, 0);
  endtask

  task automatic bring_up(bit [31:0] m0[CHIPS], bit [31:0] m1[CHIPS], int timeout, int chain_timeout); /*verilator no_inline_task*/
    power_up(8);
    fork
      configure(0, m0[0], m1[0], timeout, chain_setting(0, 0, 1), chain_timeout);
      configure(1, m0[1], m1[1], timeout, chain_setting(1, 1, 0), chain_timeout);
    join
    reg_write(1, `TAK_R_CTRL, 32'h1);
    reg_write(0, `TAK_R_CTRL, 32'h1);
  endtask

  // ------------------------------------------------------------------
  // End-of-run checks
  // ------------------------------------------------------------------
  bit [31:0] counter_mask[CHIPS][CHAIN_COUNTERS];
  bit [31:0] chain_status_mask[CHIPS] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};

  task automatic check_chip(int c); /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] model_status;
    bit [31:0] level;
    use_chip(c);
    check_reg(c, `TAK_R_STICKY, ~sb[c].sticky_ignore, "STICKY");
    // The model takes for the chain counters and CHAIN_STATUS[18:16] every
    // value that the cycles of the run allow, such as the split of upstream
    // drops between CHAIN_DROPPED and CHAIN_IDLE_DROPS when the upstream side
    // turns idle with words queued
    if (sb[c].counters_valid)
      for (int k = 0; k < CHAIN_COUNTERS; k++)
        check_reg(c, 12'(`TAK_R_COUNTER0 + 4 * k), counter_mask[c][k], $sformatf("COUNTER%0d", k));
    reg_read(c, `TAK_R_STATUS, value);
    use_chip(c);
    model_status = tak_model_reg_read({20'h0, `TAK_R_STATUS});
    if (!value[0]) error($sformatf("chip %0d STATUS %08x: datapath not idle at the end", c, value));
    if (value[5:2] != 0) error($sformatf("chip %0d STATUS %08x: flush, load, check or spy busy at the end", c, value));
    if (value[1] != model_status[1] || value[15:8] != model_status[15:8])
      error($sformatf("chip %0d STATUS %08x, model %08x: commit pending or active generation", c, value, model_status));
    check_reg(c, `TAK_R_ACT_MODE0, 32'hFFFF_FFFF, "ACT_MODE0");
    check_reg(c, `TAK_R_ACT_MODE1, 32'hFFFF_FFFF, "ACT_MODE1");
    check_reg(c, `TAK_R_CTRL, 32'h7, "CTRL");
    check_reg(c, `TAK_R_CHAIN, 32'hFFFF_FFFF, "CHAIN");
    check_reg(c, `TAK_R_CHAIN_TIMEOUT, 32'hFFFF_FFFF, "CHAIN_TIMEOUT");
    check_reg(c, `TAK_R_CHAIN_STATUS, chain_status_mask[c], "CHAIN_STATUS");

    // The queue peaks depend on timing, so only their bounds are checked
    reg_read(c, `TAK_R_CHAIN_LEVEL, level);
    if (level[`TAK_CHL_LOCAL] > `TAK_CHAIN_LOCAL_DEPTH || level[`TAK_CHL_UP] > `TAK_CHAIN_UP_DEPTH)
      error($sformatf("chip %0d CHAIN_LEVEL %08x above the queue depths", c, level));
    if (c == 0 && level[`TAK_CHL_UP] != 0) error($sformatf("chip 0 CHAIN_LEVEL %08x with no upstream", level));

    // irq follows the masked sticky flags
    reg_write(c, `TAK_R_IRQ_MASK, 32'hFFFF_FFFF);
    clocks(4);
    use_chip(c);
    if (irq[c] !== 1'(tak_model_irq()) && sb[c].sticky_ignore == 0)
      error($sformatf("chip %0d irq %0d with a full mask, model %0d", c, irq[c], tak_model_irq()));
    reg_write(c, `TAK_R_IRQ_MASK, 32'h0);
  endtask

  task automatic end_checks(); /*verilator no_inline_task*/
    wait_drained(400);
    for (int c = 0; c < CHIPS; c++) check_chip(c);
    for (int c = 0; c < CHIPS; c++) begin
      use_chip(c);
      if (!sb[c].drained()) error($sformatf("chip %0d: the model holds words that never came", c));
      if (frame_words[c].size() != 0) error($sformatf("chip %0d: m_mon frame of %0d words left open", c, frame_words[c].size()));
    end
    if (link_queue.size() != 0 || link_valid) error("words left on the link");
  endtask

  task automatic finish_test();
    $display("%s: chip 0 %0d m_track and %0d m_mon words, chip 1 %0d m_track and %0d m_mon words, %0d on s_chain, %0d cycles",
             test_name, sb[0].track_words, sb[0].mon_words, sb[1].track_words, sb[1].mon_words, chain_accepted, cycle);
    $display("%s: chip 1 merged %0d events, %0d local and %0d upstream road words, faults form %0d tag %0d timeout %0d count %0d lost %0d, %0d flushed",
             test_name, mon_ends[1], local_roads_seen, upstream_roads_seen, merged_faults[0], merged_faults[1],
             merged_faults[2], merged_faults[3], merged_faults[4], merged_flushed);
    if (errors() == 0) $display("TEST PASSED %s", test_name);
    else $fatal(1, "TEST FAILED %s: %0d errors", test_name, errors());
    $finish;
  endtask

`include "tak_chain_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "chain_random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    for (int c = 0; c < CHIPS; c++) begin
      tables[c] = new();
      tables[c].num_banks = NUM_BANKS;
      tables[c].bank_patterns = BANK_PATTERNS;
      tables[c].clear();
      gen[c] = new(tables[c]);
      sb[c] = new();
      sb[c].bank_limit = PATTERNS;
      void'($value$plusargs("report_limit=%d", sb[c].report_limit));
      for (int k = 0; k < CHAIN_COUNTERS; k++) counter_mask[c][k] = 32'hFFFF_FFFF;
      for (int t = 0; t < 256; t++) tag_last_input[c][t] = 0;
      // Every commit under traffic names the tag of an event not yet sent,
      // and an untagged one is written with run clear, so the model can take
      // each at the start of its event
      use_chip(c);
      tak_model_resolve_external(0);
      tak_model_init(NUM_BANKS, BANK_PATTERNS);
      sb[c].port_reset();
    end
    model_ready = 1;
    $display("test %s seed %0d", test_name, seed);
    run_chain_test(test_name);
    end_checks();
    finish_test();
  end

endmodule
