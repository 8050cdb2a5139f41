// Top-level testbench of tak_top, one-bank build, checked against the reference model
`include "tak_defs.vh"

module tb_tak_top;
  import tak_tb_pkg::*;

  // The run tasks and the busiest helpers carry no_inline_task, so that each becomes a C++
  // function of its own. Inlined, they made the initial block one function of a million lines,
  // for which gcc needed more than 8 GB at -O0. IMPURE is turned off because every such task uses
  // testbench variables, and Verilator's timing scheduler follows those writes through the calls.
  // verilator lint_off IMPURE

  parameter int NUM_BANKS = 1;
  parameter int BANK_PATTERNS = 512;
  localparam int PATTERNS = NUM_BANKS * BANK_PATTERNS;

  // Clock, reset, cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 400000;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk)
    if (cycle >= max_cycles)
      $fatal(1, "TEST FAILED: watchdog at %0d cycles (%0d m_track and %0d m_mon words expected, %0d hit words queued, %0d load beats queued, %0d s_chain beats queued, AXI state %0d)",
             cycle, tak_model_track_avail(), tak_model_mon_avail(), queued_words(), load_queue.size(),
             chain_queue.size(), axi_state);

  // Ports
  logic [255:0] s_hit_tdata;
  logic [63:0]  s_hit_tuser;
  logic [7:0]   s_hit_tlast;
  logic [7:0]   s_hit_tvalid;
  logic [7:0]   s_hit_tready;
  logic [255:0] m_track_tdata;
  logic         m_track_tlast;
  logic         m_track_tvalid;
  logic         m_track_tready;
  logic [31:0]  m_mon_tdata;
  logic         m_mon_tlast;
  logic         m_mon_tvalid;
  logic         m_mon_tready;
  logic [31:0]  s_chain_tdata;
  logic         s_chain_tlast;
  logic         s_chain_tvalid;
  logic         s_chain_tready;
  logic [63:0]  s_load_tdata;
  logic         s_load_tlast;
  logic         s_load_tvalid;
  logic         s_load_tready;
  logic [11:0]  s_axil_awaddr;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [31:0]  s_axil_wdata;
  logic [3:0]   s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [11:0]  s_axil_araddr;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic         irq;

  // A synthesized netlist has its build built in and takes no parameters
  tak_top
`ifndef TAK_GLS
  #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_PATTERNS(BANK_PATTERNS)
  )
`endif
  dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_hit_tdata(s_hit_tdata),
    .s_hit_tuser(s_hit_tuser),
    .s_hit_tlast(s_hit_tlast),
    .s_hit_tvalid(s_hit_tvalid),
    .s_hit_tready(s_hit_tready),
    .m_track_tdata(m_track_tdata),
    .m_track_tlast(m_track_tlast),
    .m_track_tvalid(m_track_tvalid),
    .m_track_tready(m_track_tready),
    .m_mon_tdata(m_mon_tdata),
    .m_mon_tlast(m_mon_tlast),
    .m_mon_tvalid(m_mon_tvalid),
    .m_mon_tready(m_mon_tready),
    .s_chain_tdata(s_chain_tdata),
    .s_chain_tlast(s_chain_tlast),
    .s_chain_tvalid(s_chain_tvalid),
    .s_chain_tready(s_chain_tready),
    .s_load_tdata(s_load_tdata),
    .s_load_tlast(s_load_tlast),
    .s_load_tvalid(s_load_tvalid),
    .s_load_tready(s_load_tready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .irq(irq)
  );

  tak_tables     tables;
  tak_event_gen  gen;
  tak_scoreboard sb;
  string         test_name;
  int            seed = 1;

  // ------------------------------------------------------------------
  // s_hit drivers
  // ------------------------------------------------------------------
  hit_item_t hit_queue[8][$];
  bit [31:0] hit_data[8];
  bit [7:0]  hit_tag[8];
  bit        hit_last[8];
  bit        hit_valid[8];
  int        hit_idle[8];
  bit        hit_hold = 0;
  int        lane_budget[8] = '{default: -1};
  bit        lane_in_event[8];

  for (genvar l = 0; l < 8; l++) begin : lane
    assign s_hit_tdata[32 * l +: 32] = hit_data[l];
    assign s_hit_tuser[8 * l +: 8] = hit_tag[l];
    assign s_hit_tlast[l] = hit_last[l];
    assign s_hit_tvalid[l] = hit_valid[l];

    always @(posedge clk) begin
      if (!hit_valid[l] || s_hit_tready[l]) begin
        if (hit_valid[l]) hit_idle[l] = 0;
        else hit_idle[l] = hit_idle[l] + 1;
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
      end
    end
  end

  // ------------------------------------------------------------------
  // s_load driver
  // ------------------------------------------------------------------
  load_beat_t load_queue[$];
  bit [63:0]  load_data;
  bit         load_last;
  bit         load_valid;
  int         load_idle;
  int         load_gap_percent = 0;

  assign s_load_tdata = load_data;
  assign s_load_tlast = load_last;
  assign s_load_tvalid = load_valid;

  always @(posedge clk) begin
    if (!load_valid || s_load_tready) begin
      if (load_valid) load_idle = 0;
      else load_idle = load_idle + 1;
      if (load_queue.size() > 0 && load_idle >= load_queue[0].gap) begin
        load_beat_t beat;
        beat = load_queue.pop_front();
        load_valid <= 1'b1;
        load_data <= beat.data;
        load_last <= beat.last;
      end else load_valid <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // s_chain driver, quiet unless a test queues beats
  // ------------------------------------------------------------------
  chain_beat_t chain_queue[$];
  bit [31:0]   chain_data;
  bit          chain_last;
  bit          chain_valid = 0;
  int          chain_idle;
  bit          chain_hold = 0;
  int          chain_gap_percent = 0;
  int          chain_gap_max = 0;

  assign s_chain_tdata = chain_data;
  assign s_chain_tlast = chain_last;
  assign s_chain_tvalid = chain_valid;

  always @(posedge clk) begin
    if (!chain_valid || s_chain_tready) begin
      if (chain_valid) chain_idle = 0;
      else chain_idle = chain_idle + 1;
      if (chain_queue.size() > 0 && !chain_hold && chain_idle >= chain_queue[0].gap &&
          cycle >= chain_queue[0].not_before) begin
        chain_beat_t beat;
        beat = chain_queue.pop_front();
        chain_valid <= 1'b1;
        chain_data <= beat.data;
        chain_last <= beat.last;
      end else chain_valid <= 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // AXI4-Lite master, m_track and m_mon sinks
  // ------------------------------------------------------------------
  typedef struct {
    bit        write;
    bit [11:0] address;
    bit [31:0] data;
    int        id;
    bit        pair;
    bit [11:0] read_address;
  } axi_request_t;

  typedef enum int {AXI_IDLE, AXI_WRITE, AXI_WRITE_RESP, AXI_READ, AXI_READ_DATA, AXI_PAIR} axi_state_t;

  axi_request_t axi_queue[$];
  axi_request_t axi_current;
  axi_state_t   axi_state = AXI_IDLE;
  bit           axi_aw_done;
  bit           axi_w_done;
  bit           axi_awvalid;
  bit           axi_wvalid;
  bit [11:0]    axi_awaddr;
  bit [11:0]    axi_araddr;
  bit [31:0]    axi_wdata;
  bit [31:0]    axi_result[int];
  bit           axi_aborted[int];
  int           axi_next_id = 0;
  longint       axi_accept_cycle[int];
  longint       axi_read_accept_cycle[int];
  bit           axi_ar_done;
  bit           axi_b_done;
  bit           axi_r_done;
  bit [31:0]    axi_pair_data;
  // Some run tasks force arvalid or set the ready bits with blocking writes. As functions of
  // their own they hide from Verilator that these writes come from the initial block, so it
  // reports BLKANDNBLK, although it commits the always blocks' writes to these bits through a
  // mask just as it did with the tasks inlined.
  // verilator lint_off BLKANDNBLK
  bit           axi_arvalid;
  bit           axi_bready = 1'b1;
  bit           axi_rready = 1'b1;
  // verilator lint_on BLKANDNBLK
  int           axi_ready_percent = 100;
  int           axi_busy_cycles = 0;
  int           axi_limit = 2000;

  // Response stalls, drawn only when asked for so that other runs keep their random sequence
  always @(posedge clk)
    if (axi_ready_percent < 100) begin
      axi_bready <= chance(axi_ready_percent);
      axi_rready <= chance(axi_ready_percent);
    end

  assign s_axil_awaddr = axi_awaddr;
  assign s_axil_awvalid = axi_awvalid;
  assign s_axil_wdata = axi_wdata;
  assign s_axil_wstrb = 4'hF;
  assign s_axil_wvalid = axi_wvalid;
  assign s_axil_bready = axi_bready;
  assign s_axil_araddr = axi_araddr;
  assign s_axil_arvalid = axi_arvalid;
  assign s_axil_rready = axi_rready;

  bit     track_ready;
  bit     mon_ready;
  int     track_ready_percent = 100;
  int     mon_ready_percent = 100;
  bit     track_hold = 0;
  bit     mon_hold = 0;
  int     track_stall_left = 0;
  int     mon_stall_left = 0;
  int     boundary_stall_percent = 0;
  int     boundary_stall_min = 0;
  int     boundary_stall_max = 0;
  int     track_hold_after = 0;
  longint track_open_words = 0;
  bit [7:0] track_open_tag;
  longint mon_open_words = 0;
  longint mon_open_roads = 0;
  bit [7:0] mon_open_tag;
  bit     track_pending = 0;
  bit [255:0] track_pending_data;
  bit     track_pending_last;
  bit     mon_pending = 0;
  bit [31:0] mon_pending_data;
  bit     mon_pending_last;

  assign m_track_tready = track_ready;
  assign m_mon_tready = mon_ready;

  // ------------------------------------------------------------------
  // Testbench view of the registers and of the traffic
  // ------------------------------------------------------------------
  bit [31:0] shadow0 = `TAK_M0_RESET;
  bit [31:0] shadow1 = `TAK_M1_RESET;

  // Layer count of each event as sent, from the commits in program order
  bit        shape_six = 0;
  longint    lane_first_accept[8];
  longint    load_first_accept = 0;
  bit [7:0]  last_road_tag;
  int        last_road = -1;
  bit        commit_readback = 0;
  bit        schedule_eight = 1;
  bit        schedule_pending = 0;
  bit        schedule_by_tag;
  bit [7:0]  schedule_tag;
  bit        schedule_next_eight;
  bit        tb_run = 0;
  longint    run_set_cycle = 0;
  bit        flush_exact = 0;
  bit        flush_prefix = 0;
  bit        write_deferred = 0;
  bit        clear_deferred = 0;
  bit        run_deferred = 0;
  bit [31:0] run_data;
  bit [11:0] deferred_address;
  bit [31:0] deferred_data;

  int        tag_words[8][256];
  bit        tag_ended[8][256];
  longint    tag_last_input[256];
  longint    latencies[$];
  longint    hit_backpressure = 0;
  bit        count_backpressure = 0;
  int        reset_request = 0;
  longint    reset_release_cycle = 0;
  longint    walk_reported = -1;
  int        reset_left = 0;
  bit        model_ready = 0;
  bit        verbose = 0;
  bit        check_reset_ports = 0;
  int        reset_port_cycles[9];
  longint    reset_start_cycle = 0;
  bit        powered = 0;
  int        road_log[$];
  longint    chain_accepted = 0;
  longint    chain_accept_cycle = -1;

  // CHAIN as written and as taken at the last run set
  bit [`TAK_CH_W-1:0] chain_shadow = 0;
  bit [`TAK_CH_W-1:0] chain_active = 0;

  // Words of the open m_mon frame, and a road word whose bitmap word is due
  bit [31:0] mon_frame_words[$];
  bit        mon_packet_open = 0;

  // Run sets at which the model began a second outcome
  int        model_forks = 0;

  // Negative run: the first m_mon end-event word 1 to 4 tags after this one
  // is kept from the scoreboard
  int        mon_hide_after = -1;
  int        mon_hidden = 0;

  // A flush with the output ports held still is predicted exactly: the
  // model keeps the beat on each port and closes the open frames. Any other
  // flush leaves a window in which only framing is checked.
  function automatic void note_write(bit [11:0] address, bit [31:0] data);
    int refused = tak_model_forks_refused();
    int outcomes = tak_model_instances();
    if (verbose) $display("cycle %0d: write %03x = %08x", cycle, address, data);
    tak_model_reg_write({20'h0, address}, data);
    if (tak_model_instances() > outcomes) model_forks++;
    if (tak_model_forks_refused() != refused)
      sb.error($sformatf("cycle %0d: the model has no room for another outcome of the run set", cycle));
    case (address & 12'hFFC)
      `TAK_R_CTRL: begin
        if (data[1] && tak_model_instances() > 1)
          sb.error($sformatf("cycle %0d: flush while the model runs %0d outcomes, which is not judged", cycle,
                             tak_model_instances()));
        if (data[0] && !tb_run) begin
          run_set_cycle = cycle;
          chain_active = chain_shadow;
          sb.local_chip = chain_active[`TAK_CH_UP] ? int'(chain_active[`TAK_CH_ID]) : -1;
        end
        tb_run = data[0];
        if (data[1] && flush_exact) tak_model_flush_held(int'(m_track_tvalid), int'(m_mon_tvalid));
        else if (data[1] && flush_prefix) sb.flush_window = 1;
        else if (data[1]) begin
          tak_model_flush();
          sb.enter_skip(track_open_words, track_open_tag, mon_open_words, mon_open_roads, mon_open_tag);
        end
      end
      `TAK_R_STICKY: sb.sticky_ignore &= ~data;
      `TAK_R_COMMIT: sb.note_commit(cycle, data, shadow0);
      `TAK_R_MODE0: shadow0 = data;
      `TAK_R_MODE1: shadow1 = data;
      `TAK_R_CHAIN: chain_shadow = data[`TAK_CH_W-1:0] & 10'h30F;
      default: ;
    endcase
  endfunction

  // A CTRL write takes effect in the cycle its write response is raised, so
  // the model gets every field then. Words accepted before it are judged with
  // the old run, and a flush empties them. The clear and run go ahead of the
  // words of that cycle, the flush after them. Other writes still reach the
  // model at the handshake.
  function automatic void accept_write(bit [11:0] address, bit [31:0] data);
    if ((address & 12'hFFC) == `TAK_R_CTRL && data[2]) begin
      clear_deferred = 1;
      data[2] = 1'b0;
    end
    if ((address & 12'hFFC) == `TAK_R_CTRL && data[1]) begin
      write_deferred = 1;
      deferred_address = address;
      deferred_data = data;
    end else if ((address & 12'hFFC) == `TAK_R_CTRL) begin
      run_deferred = 1;
      run_data = data;
    end else begin
      note_write(address, data);
    end
  endfunction

  function automatic void port_reset_state();
    tak_model_init(NUM_BANKS, BANK_PATTERNS);
    schedule_eight = 1;
    schedule_pending = 0;
    sb.port_reset();
    shadow0 = `TAK_M0_RESET;
    shadow1 = `TAK_M1_RESET;
    tb_run = 0;
    track_open_words = 0;
    mon_open_words = 0;
    mon_open_roads = 0;
    lane_in_event = '{default: 1'b0};
    last_road = -1;
    mon_frame_words.delete();
    mon_packet_open = 0;
    chain_shadow = 0;
    chain_active = 0;
    sb.local_chip = -1;
  endfunction

  // With the upstream enable set, road words of other chips come from s_chain and keep their own
  // order and addresses. An event in flight over a run set may still carry the old chip ID, and is
  // then left out of these checks.
  function automatic bit local_road(bit [31:0] word);
    return !chain_active[`TAK_CH_UP] || word[`TAK_MR_CHIP] == chain_active[`TAK_CH_ID];
  endfunction

  // Every m_mon word has even parity and names its event, and a packet is never split
  function automatic void mon_frame_check(bit [31:0] word, bit last);
    bit [1:0] kind = word[31:30];
    if (^word) sb.error($sformatf("cycle %0d: m_mon word %08x with odd parity", cycle, word));
    if (kind == 2'd3) sb.error($sformatf("cycle %0d: m_mon word %08x of kind 3", cycle, word));
    if (mon_packet_open && (kind != 2'd1 || word[`TAK_MB_TAG] != mon_frame_words[$][20:13]))
      sb.error($sformatf("cycle %0d: m_mon word %08x where the bitmap word of road word %08x is due", cycle, word,
                         mon_frame_words[$]));
    if (kind == 2'd1 && !mon_packet_open)
      sb.error($sformatf("cycle %0d: m_mon bitmap word %08x without its road word", cycle, word));
    mon_packet_open = kind == 2'd0 && word[`TAK_MR_BITMAP_FOLLOWS];
    if (!last) begin
      mon_frame_words.push_back(word);
      return;
    end
    foreach (mon_frame_words[i])
      if (mon_frame_words[i][20:13] != word[7:0]) begin
        sb.error($sformatf("cycle %0d: m_mon word %08x of event %0d in the frame of event %0d", cycle,
                           mon_frame_words[i], mon_frame_words[i][20:13], word[7:0]));
        break;
      end
    mon_frame_words.delete();
  endfunction

  // Central sampling: every handshake of the cycle that just ended goes to
  // the model here, in a fixed order, so hits, loads and register writes of
  // one cycle reach it as the block saw them
  always @(posedge clk) begin
    if (!powered) begin
      rst_n <= 1'b0;
      if (model_ready && reset_request > 0) begin
        powered = 1;
        reset_start_cycle = cycle;
        reset_port_cycles = '{default: 0};
        port_reset_state();
        reset_left = reset_request;
        reset_request = 0;
      end
    end else begin
      tak_model_cycle(cycle);

      // Counter clear and run of the cycle, ahead of the words they judge
      if (!rst_n) clear_deferred = 0;
      if (rst_n && clear_deferred && s_axil_bvalid) begin
        clear_deferred = 0;
        tak_model_counter_clear();
        sb.counters_valid = 1;
      end
      if (!rst_n) run_deferred = 0;
      if (rst_n && run_deferred && s_axil_bvalid) begin
        run_deferred = 0;
        note_write(`TAK_R_CTRL, run_data);
      end

      // Ports in reset: quiet from the second cycle with rst_n low, because
      // the reset is synchronous; reported per port when the reset ends
      if (!rst_n && check_reset_ports && cycle > reset_start_cycle) begin
        bit [8:0] seen;
        seen = {s_axil_rvalid, s_axil_bvalid, s_axil_arready, s_axil_wready, s_axil_awready,
                s_hit_tready != 8'h0, s_load_tready, m_track_tvalid, m_mon_tvalid};
        for (int p = 0; p < 9; p++) if (seen[p]) reset_port_cycles[p]++;
      end

      // Hits
      for (int l = 0; l < 8; l++) begin
        if (hit_valid[l] && s_hit_tready[l] && rst_n) begin
          model_hit(l, hit_data[l], hit_tag[l], hit_last[l]);
          if (sb.first_in[hit_tag[l]] < 0) sb.first_in[hit_tag[l]] = cycle;
          // A word up to four events ahead can start an event that has no word in yet
          for (int k = 1; k <= 4; k++) if (sb.first_in[8'(hit_tag[l] - k)] < 0) sb.first_in[8'(hit_tag[l] - k)] = cycle;
          if (lane_first_accept[l] < 0) lane_first_accept[l] = cycle;
          lane_in_event[l] = !hit_last[l];
          tag_words[l][hit_tag[l]]++;
          if (hit_last[l]) begin
            tag_ended[l][hit_tag[l]] = 1;
            if (tag_last_input[hit_tag[l]] < cycle) tag_last_input[hit_tag[l]] = cycle;
          end
          if (sb.skip) sb.leave_skip();
        end
        if (hit_valid[l] && !s_hit_tready[l] && rst_n && count_backpressure) hit_backpressure++;
      end

      // Upstream words
      if (!rst_n && s_chain_tready) sb.error($sformatf("cycle %0d: s_chain tready high with rst_n low", cycle));
      if (chain_valid && s_chain_tready && rst_n) begin
        tak_model_chain_word(chain_data, int'(chain_last), cycle);
        chain_accepted++;
        chain_accept_cycle = cycle;
        if (verbose) $display("cycle %0d: s_chain %08x%s", cycle, chain_data, chain_last ? " last" : "");
      end

      // Load beats
      if (load_valid && s_load_tready && rst_n) begin
        tak_model_load_beat(load_data, int'(load_last));
        if (load_first_accept < 0) load_first_accept = cycle;
      end
      if (s_load_tready && rst_n && tb_run && cycle > run_set_cycle + 8)
        sb.error($sformatf("cycle %0d: s_load tready with run set", cycle));

      // Copy walk after every port reset, at least N cycles from the first edge with rst_n high
      if (s_load_tready && rst_n && cycle < reset_release_cycle + PATTERNS && walk_reported != reset_release_cycle) begin
        walk_reported = reset_release_cycle;
        sb.error($sformatf("cycle %0d: s_load tready %0d cycles after the reset, inside the copy walk of %0d", cycle,
                           cycle - reset_release_cycle, PATTERNS));
      end

      // AXI4-Lite
      if (!rst_n && (axi_state == AXI_WRITE_RESP || axi_state == AXI_READ_DATA ||
                     (axi_state == AXI_WRITE && (axi_aw_done || axi_w_done)) ||
                     (axi_state == AXI_PAIR && (axi_aw_done || axi_w_done || axi_ar_done)))) begin
        axi_aborted[axi_current.id] = 1;
        axi_result[axi_current.id] = 0;
        axi_awvalid <= 1'b0;
        axi_wvalid <= 1'b0;
        axi_arvalid <= 1'b0;
        axi_state = AXI_IDLE;
      end
      if (rst_n && (s_axil_bvalid && axi_state != AXI_WRITE_RESP &&
                    !(axi_state == AXI_PAIR && axi_aw_done && axi_w_done && !axi_b_done)))
        sb.error($sformatf("cycle %0d: bvalid without a write", cycle));
      if (rst_n && (s_axil_rvalid && axi_state != AXI_READ_DATA &&
                    !(axi_state == AXI_PAIR && axi_ar_done && !axi_r_done)))
        sb.error($sformatf("cycle %0d: rvalid without a read", cycle));
      if (!rst_n) write_deferred = 0;
      if (rst_n && write_deferred && s_axil_bvalid) begin
        write_deferred = 0;
        note_write(deferred_address, deferred_data);
      end
      case (axi_state)
        AXI_IDLE:
          if (axi_queue.size() > 0) begin
            axi_current = axi_queue.pop_front();
            if (axi_current.pair) begin
              axi_awvalid <= 1'b1;
              axi_wvalid <= 1'b1;
              axi_arvalid <= 1'b1;
              axi_awaddr <= axi_current.address;
              axi_wdata <= axi_current.data;
              axi_araddr <= axi_current.read_address;
              axi_aw_done = 0;
              axi_w_done = 0;
              axi_ar_done = 0;
              axi_b_done = 0;
              axi_r_done = 0;
              axi_state = AXI_PAIR;
            end else if (axi_current.write) begin
              axi_awvalid <= 1'b1;
              axi_wvalid <= 1'b1;
              axi_awaddr <= axi_current.address;
              axi_wdata <= axi_current.data;
              axi_aw_done = 0;
              axi_w_done = 0;
              axi_state = AXI_WRITE;
            end else begin
              axi_arvalid <= 1'b1;
              axi_araddr <= axi_current.address;
              axi_state = AXI_READ;
            end
          end
        AXI_WRITE: if (rst_n) begin
          if (axi_awvalid && s_axil_awready) begin
            axi_awvalid <= 1'b0;
            axi_aw_done = 1;
          end
          if (axi_wvalid && s_axil_wready) begin
            axi_wvalid <= 1'b0;
            axi_w_done = 1;
          end
          if (axi_aw_done && axi_w_done) begin
            axi_accept_cycle[axi_current.id] = cycle;
            accept_write(axi_current.address, axi_current.data);
            axi_state = AXI_WRITE_RESP;
          end
        end
        AXI_WRITE_RESP: if (rst_n && s_axil_bvalid && s_axil_bready) begin
          if (s_axil_bresp != 2'b00) sb.error($sformatf("bresp %0d at %03x", s_axil_bresp, axi_current.address));
          axi_result[axi_current.id] = 0;
          axi_state = AXI_IDLE;
        end
        AXI_READ: if (rst_n && axi_arvalid && s_axil_arready) begin
          axi_arvalid <= 1'b0;
          axi_accept_cycle[axi_current.id] = cycle;
          axi_state = AXI_READ_DATA;
        end
        AXI_READ_DATA: if (rst_n && s_axil_rvalid && s_axil_rready) begin
          if (s_axil_rresp != 2'b00) sb.error($sformatf("rresp %0d at %03x", s_axil_rresp, axi_current.address));
          axi_result[axi_current.id] = s_axil_rdata;
          axi_state = AXI_IDLE;
        end
        // A write and a read presented together, whose responses may come in
        // either order, each after its own request
        AXI_PAIR: if (rst_n) begin
          bit write_was_done;
          bit read_was_done;
          write_was_done = axi_aw_done && axi_w_done;
          read_was_done = axi_ar_done;
          if (write_was_done && s_axil_bvalid && s_axil_bready && !axi_b_done) begin
            if (s_axil_bresp != 2'b00) sb.error($sformatf("bresp %0d at %03x", s_axil_bresp, axi_current.address));
            axi_b_done = 1;
          end
          if (read_was_done && s_axil_rvalid && s_axil_rready && !axi_r_done) begin
            if (s_axil_rresp != 2'b00) sb.error($sformatf("rresp %0d at %03x", s_axil_rresp, axi_current.read_address));
            axi_pair_data = s_axil_rdata;
            axi_r_done = 1;
          end
          if (axi_awvalid && s_axil_awready) begin
            axi_awvalid <= 1'b0;
            axi_aw_done = 1;
          end
          if (axi_wvalid && s_axil_wready) begin
            axi_wvalid <= 1'b0;
            axi_w_done = 1;
          end
          if (!write_was_done && axi_aw_done && axi_w_done) begin
            axi_accept_cycle[axi_current.id] = cycle;
            accept_write(axi_current.address, axi_current.data);
          end
          if (axi_arvalid && s_axil_arready) begin
            axi_arvalid <= 1'b0;
            axi_ar_done = 1;
            axi_read_accept_cycle[axi_current.id] = cycle;
          end
          if (axi_b_done && axi_r_done) begin
            axi_result[axi_current.id] = axi_pair_data;
            axi_state = AXI_IDLE;
          end
        end
        default: ;
      endcase

      // Register access limit. A response that never comes would otherwise hold the test in
      // axi_wait until the run's own watchdog, which the spy tests set to millions of cycles.
      if (axi_state == AXI_IDLE || !rst_n) axi_busy_cycles = 0;
      else axi_busy_cycles++;
      if (axi_busy_cycles > axi_limit)
        $fatal(1, "TEST FAILED: AXI4-Lite %s at %03x without a response for %0d cycles (state %0d)",
               axi_kind(axi_current), axi_current.address, axi_limit, axi_state);

      // m_track: stability of a stalled beat, then the scoreboard
      if (rst_n && track_pending && (!m_track_tvalid || m_track_tdata !== track_pending_data ||
                                     m_track_tlast !== track_pending_last))
        sb.error($sformatf("cycle %0d: m_track beat changed or dropped while stalled", cycle));
      track_pending = rst_n && m_track_tvalid && !track_ready;
      track_pending_data = m_track_tdata;
      track_pending_last = m_track_tlast;
      if (rst_n && m_track_tvalid && track_ready) begin
        bit [7:0] tag;
        tag = m_track_tdata[255] ? m_track_tdata[`TAK_EE_TAG] : m_track_tdata[`TAK_TK_TAG];
        if (sb.first_out[tag] < 0) sb.first_out[tag] = cycle;
        sb.track_word(m_track_tdata, m_track_tlast, cycle);
        if (m_track_tlast && m_track_tdata[255])
          latencies.push_back(cycle - tag_last_input[m_track_tdata[`TAK_EE_TAG]]);
        if (m_track_tlast) track_open_words = 0;
        else begin
          track_open_words++;
          track_open_tag = m_track_tdata[`TAK_TK_TAG];
        end
        if (m_track_tlast && chance(boundary_stall_percent))
          track_stall_left = urange(boundary_stall_min, boundary_stall_max);
        if (track_hold_after > 0 && track_open_words == longint'(track_hold_after)) track_hold = 1;
      end

      if (rst_n && mon_pending && (!m_mon_tvalid || m_mon_tdata !== mon_pending_data ||
                                   m_mon_tlast !== mon_pending_last))
        sb.error($sformatf("cycle %0d: m_mon beat changed or dropped while stalled", cycle));
      if (rst_n && m_mon_tvalid && mon_ready) mon_frame_check(m_mon_tdata, m_mon_tlast);
      mon_pending = rst_n && m_mon_tvalid && !mon_ready;
      mon_pending_data = m_mon_tdata;
      mon_pending_last = m_mon_tlast;
      if (rst_n && m_mon_tvalid && mon_ready) begin
        if (m_mon_tdata[31:30] != 2'd1) begin
          bit [7:0] tag;
          tag = m_mon_tdata[31:30] == 2'd0 ? m_mon_tdata[20:13] : m_mon_tdata[7:0];
          if (sb.first_out[tag] < 0) sb.first_out[tag] = cycle;
        end
        if (m_mon_tlast && mon_hide_after >= 0 && 8'(m_mon_tdata[7:0] - 8'(mon_hide_after)) inside {[1 : 4]}) begin
          $display("cycle %0d: m_mon end-event word of tag %0d hidden from the scoreboard", cycle, m_mon_tdata[7:0]);
          mon_hide_after = -1;
          mon_hidden++;
        end else sb.mon_word(m_mon_tdata, m_mon_tlast, cycle);
        if (m_mon_tdata[31:30] == 2'd0 && local_road(m_mon_tdata)) begin
          road_log.push_back(int'(m_mon_tdata[11:0]));
          if (last_road >= 0 && m_mon_tdata[20:13] == last_road_tag && int'(m_mon_tdata[11:0]) <= last_road)
            sb.error($sformatf("cycle %0d: road %0d of event %0d follows road %0d", cycle, m_mon_tdata[11:0],
                               m_mon_tdata[20:13], last_road));
          last_road = int'(m_mon_tdata[11:0]);
          last_road_tag = m_mon_tdata[20:13];
        end
        if (m_mon_tlast) last_road = -1;
        if (m_mon_tlast) begin
          mon_open_words = 0;
          mon_open_roads = 0;
        end else begin
          mon_open_words++;
          if (m_mon_tdata[31:30] == 2'd0) begin
            mon_open_roads++;
            mon_open_tag = m_mon_tdata[20:13];
          end
        end
        if (m_mon_tlast && chance(boundary_stall_percent))
          mon_stall_left = urange(boundary_stall_min, boundary_stall_max);
      end

      // Sink readiness for the next cycle
      if (track_hold) track_ready <= 1'b0;
      else if (track_stall_left > 0) begin
        track_stall_left--;
        track_ready <= 1'b0;
      end else if (m_track_tvalid && m_track_tlast && !track_pending && chance(boundary_stall_percent)) begin
        track_stall_left = urange(boundary_stall_min, boundary_stall_max);
        track_ready <= 1'b0;
      end else track_ready <= chance(track_ready_percent);

      if (mon_hold) mon_ready <= 1'b0;
      else if (mon_stall_left > 0) begin
        mon_stall_left--;
        mon_ready <= 1'b0;
      end else mon_ready <= chance(mon_ready_percent);

      // Port reset requests from the test
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) begin
          string names[9] = '{"m_mon tvalid", "m_track tvalid", "s_load tready", "s_hit tready", "awready",
                              "wready", "arready", "bvalid", "rvalid"};
          for (int p = 0; p < 9; p++)
            if (reset_port_cycles[p] > 0)
              sb.error($sformatf("cycle %0d: %0s high in %0d of the %0d reset cycles after the first",
                                 cycle, names[p], reset_port_cycles[p], cycle - reset_start_cycle));
          rst_n <= 1'b1;
          reset_release_cycle = cycle + 1;
        end
      end else if (reset_request > 0) begin
        rst_n <= 1'b0;
        reset_start_cycle = cycle + 1;
        reset_port_cycles = '{default: 0};
        port_reset_state();
        reset_left = reset_request;
        reset_request = 0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Test helpers
  // ------------------------------------------------------------------
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int axi_submit(bit write, bit [11:0] address, bit [31:0] data);
    axi_request_t request;
    request.write = write;
    request.address = address;
    request.data = data;
    request.id = axi_next_id++;
    request.pair = 0;
    request.read_address = 0;
    axi_queue.push_back(request);
    return request.id;
  endfunction

  function automatic int axi_submit_pair(bit [11:0] write_address, bit [31:0] data, bit [11:0] read_address);
    axi_request_t request;
    request.write = 1;
    request.address = write_address;
    request.data = data;
    request.id = axi_next_id++;
    request.pair = 1;
    request.read_address = read_address;
    axi_queue.push_back(request);
    return request.id;
  endfunction

  function automatic string axi_kind(axi_request_t request);
    if (request.pair) return "write and read";
    if (request.write) return "write";
    return "read";
  endfunction

  task automatic axi_wait(int id);
    while (!axi_result.exists(id)) @(posedge clk);
  endtask

  task automatic reg_write(bit [11:0] address, bit [31:0] data); /*verilator no_inline_task*/
    int id = axi_submit(1, address, data);
    axi_wait(id);
  endtask

  task automatic reg_read(bit [11:0] address, output bit [31:0] data); /*verilator no_inline_task*/
    int id = axi_submit(0, address, 0);
    axi_wait(id);
    data = axi_result[id];
  endtask

  task automatic expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask, string name); /*verilator no_inline_task*/
    bit [31:0] value;
    reg_read(address, value);
    if ((value & mask) != (expected & mask))
      sb.error($sformatf("%s reads %08x, expected %08x (mask %08x)", name, value, expected, mask));
  endtask

  task automatic port_reset(int length);
    reset_request = length;
    while (reset_request != 0 || reset_left != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // The copy walk ends N to N + 4 cycles after the first edge with rst_n high. STATUS[6] must read
  // 1 on a read taken before N and 0 on one taken after N + 4, and s_load then takes a waiting
  // beat in the next cycle.
  localparam int WALK_SLACK = 4;

  task automatic check_walk(longint first, string name); /*verilator no_inline_task*/
    bit [31:0] value;
    longint accepted;
    do begin
      int id = axi_submit(0, `TAK_R_STATUS, 0);
      axi_wait(id);
      value = axi_result[id];
      accepted = axi_accept_cycle[id];
      if (!value[6] && accepted < first + PATTERNS)
        sb.error($sformatf("%s: STATUS %08x read %0d cycles after the reset, the copy walk of %0d over", name, value,
                           accepted - first, PATTERNS));
      if (value[6] && accepted > first + PATTERNS + WALK_SLACK)
        sb.error($sformatf("%s: STATUS %08x read %0d cycles after the reset, the copy walk of %0d still busy", name,
                           value, accepted - first, PATTERNS));
    end while (value[6] && accepted <= first + PATTERNS + WALK_SLACK);
  endtask

  // A check-pattern start that takes effect while STATUS[6] is set is refused. A start that meets
  // the end of the walk runs on the empty bank instead.
  task automatic check_start_in_walk(string name); /*verilator no_inline_task*/
    bit [31:0] status;
    bit [31:0] check_status;
    reg_write(`TAK_R_CHECK_CTRL, 32'h1FF);
    reg_read(`TAK_R_STATUS, status);
    do reg_read(`TAK_R_CHECK_STATUS, check_status); while (check_status[16]);
    if (status[6] && check_status != 32'h4_0000)
      sb.error($sformatf("%s: CHECK_STATUS %08x after a start during the copy walk, expected refused", name,
                         check_status));
    if (!status[6] && check_status != 32'h4_0000 && check_status != 32'h2_0000)
      sb.error($sformatf("%s: CHECK_STATUS %08x after a start at the end of the copy walk", name, check_status));
  endtask

  task automatic check_load_after_walk(longint first, string name); /*verilator no_inline_task*/
    while (load_first_accept < 0 && cycle < first + PATTERNS + 2000) @(posedge clk);
    if (load_first_accept < first + PATTERNS || load_first_accept > first + PATTERNS + WALK_SLACK + 1)
      sb.error($sformatf("%s: s_load took its first beat %0d cycles after the reset, the copy walk takes %0d to %0d",
                         name, load_first_accept < 0 ? -1 : load_first_accept - first, PATTERNS,
                         PATTERNS + WALK_SLACK));
  endtask

  task automatic load(load_beat_t beats[$]);
    foreach (beats[i]) begin
      load_beat_t beat = beats[i];
      beat.gap = chance(load_gap_percent) ? urange(1, 6) : 0;
      load_queue.push_back(beat);
    end
    while (load_queue.size() > 0 || load_valid) @(posedge clk);
  endtask

  task automatic load_tables(int pattern_count); /*verilator no_inline_task*/
    load_beat_t beats[$];
    tables.pack_all(beats, pattern_count);
    load(beats);
  endtask

  // A commit replaces one still pending, and the model starts an event as
  // soon as its words are in while the block may start it much later. So
  // once the target of the last commit has been sent we wait for the block
  // to take it before committing again.
  task automatic commit(bit [31:0] m0, bit [31:0] m1, bit by_tag, bit [7:0] tag); /*verilator no_inline_task*/
    if (!schedule_pending) begin
      bit [31:0] status;
      do reg_read(`TAK_R_STATUS, status); while (status[1]);
    end
    reg_write(`TAK_R_MODE0, m0);
    reg_write(`TAK_R_MODE1, m1);
    reg_write(`TAK_R_COMMIT, {23'h0, by_tag, tag});
    schedule_pending = 1;
    schedule_by_tag = by_tag;
    schedule_tag = tag;
    schedule_next_eight = m0[`TAK_M0_EIGHT];
  endtask

  function automatic bit eight_layers(bit [7:0] tag);
    if (schedule_pending && (!schedule_by_tag || schedule_tag == tag)) begin
      schedule_eight = schedule_next_eight;
      schedule_pending = 0;
    end
    return schedule_eight;
  endfunction

  // In a six-layer event the ingress drops layer 6 and 7 words of the event
  // only while the event is current, so those words are kept shorter than
  // every active layer and the active layers end a few cycles after their
  // last hit. Otherwise the words left over would be judged behind in a
  // following eight-layer event at a time the model cannot know.
  function automatic void six_layer_shape(tak_event ev);
    int shortest = 256;
    for (int l = 0; l < 6; l++) if (ev.hits[l].size() < shortest) shortest = ev.hits[l].size();
    for (int l = 6; l < 8; l++) begin
      while (ev.hits[l].size() > shortest) void'(ev.hits[l].pop_back());
      ev.start_gap[l] = 0;
      ev.end_gap[l] = 0;
    end
    for (int l = 0; l < 6; l++) if (ev.end_gap[l] < 3) ev.end_gap[l] = 3;
  endfunction

  task automatic set_run(bit run); /*verilator no_inline_task*/
    reg_write(`TAK_R_CTRL, {31'h0, run});
  endtask

  // Hold the hit streams while the run bit changes, so that no word meets
  // the write in the same cycle
  task automatic set_run_quiet(bit run); /*verilator no_inline_task*/
    hit_hold = 1;
    while (hit_valid.or() != 0) @(posedge clk);
    set_run(run);
    clocks(2);
    deliver_tails();
  endtask

  // Release held lanes so that layers inside an event first send the rest
  // of it up to its tlast, and the other layers wait until they have. Those
  // words are dropped at the port while the layers join, and the dropped
  // count goes to the next event started, so no layer may start an event
  // before they are gone.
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
  // the acceptance of the word before
  function automatic void push_item(int layer, hit_item_t item, int gap, longint not_before,
                                    ref bit first);
    if (first) begin
      item.not_before = (not_before > cycle + gap) ? not_before : cycle + gap;
      item.gap = 0;
      first = 0;
    end else begin
      item.not_before = 0;
      item.gap = gap;
    end
    hit_queue[layer].push_back(item);
  endfunction

  task automatic send(tak_event ev, longint not_before = 0); /*verilator no_inline_task*/
    bit eight = eight_layers(ev.tag) && !shape_six;
    if (ev.skip.or() == 0) begin
      sb.first_in[ev.tag] = -1;
      sb.first_out[ev.tag] = -1;
    end
    if (verbose) $display("cycle %0d: event %0d queued, %0d hits, %0s layers", cycle, ev.tag, ev.hit_count(),
                          eight ? "eight" : "six");
    if (!eight) six_layer_shape(ev);
    for (int l = 0; l < 8; l++) begin
      hit_item_t item;
      int n = ev.hits[l].size();
      bit first = 1;
      if (ev.skip[l]) continue;
      for (int s = 0; s < ev.stale_count[l]; s++) begin
        item.data = with_parity({8'h0, 8'(urange(0, 7)), 16'($urandom)});
        item.tag = ev.stale_tag[l];
        item.last = 0;
        push_item(l, item, ev.start_gap[l], not_before, first);
      end
      if (l == ev.cut_layer) tak_model_timeout_after(l, ev.tag, ev.stale_count[l] + ev.cut_index);
      for (int h = 0; h <= n; h++) begin
        int gap;
        item.tag = (h == ev.odd_index[l]) ? ev.odd_tag[l] : ev.tag;
        item.last = (h == n);
        item.data = (h == n) ? ev.end_word(l) : ev.hits[l][h];
        if (l == ev.cut_layer && h >= ev.cut_index) begin
          bit resume = (h == ev.cut_index);
          push_item(l, item, 0, ev.cut_resume, resume);
          continue;
        end
        if (h == n) gap = ev.end_gap[l];
        else if (h == ev.pause_index) gap = ev.pause_gap;
        else if (l >= 6 && !eight) gap = 0;
        else gap = chance(ev.word_gap_percent) ? urange(1, ev.word_gap_max) : 0;
        if (first) gap += ev.start_gap[l];
        push_item(l, item, gap, not_before, first);
      end
    end
  endtask

  task automatic wait_sent();
    while (queued_words() > 0 || hit_valid.or() != 0) @(posedge clk);
  endtask

  // Every expected word seen, then a quiet interval for extra words
  task automatic wait_drained(int quiet = 300); /*verilator no_inline_task*/
    wait_sent();
    clocks(4);
    while (!sb.drained()) @(posedge clk);
    clocks(quiet);
    if (!sb.drained()) sb.error("model produced words after the outputs were drained");
  endtask

  task automatic wait_flush_done();
    bit [31:0] status;
    do reg_read(`TAK_R_STATUS, status); while (status[2]);
  endtask

  task automatic wait_status_idle();
    bit [31:0] status;
    do reg_read(`TAK_R_STATUS, status); while (!status[0] || status[2]);
  endtask

  function automatic bit [31:0] random_mode0();
    int threshold = chance(5) ? 9 : urange(5, 8);
    bit [7:0] required = 0;
    if (chance(25)) required[urange(0, 7)] = 1'b1;
    if (chance(10)) required[urange(0, 7)] = 1'b1;
    return mode0(threshold, required, chance(80), chance(50), chance(60), chance(85),
                 chance(20) ? 0 : urange(1, 24), chance(30) ? 0 : urange(4, 8));
  endfunction

  function automatic bit [31:0] random_mode1();
    bit [15:0] dcw = chance(50) ? 16'h0 : 16'($urandom);
    int cap = chance(80) ? 256 : (chance(50) ? urange(2, 40) : urange(257, 511));
    return mode1(dcw, cap);
  endfunction

  // Random traffic with planted roads; optionally changes the mode by tag
  // before some events (the earlier events are still in flight then) and
  // writes the shadow registers while a commit is pending
  bit [7:0] next_tag = 0;

  task automatic random_events(int count, int planted_max, int commit_percent, int gap_max); /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      tak_event ev;
      if (chance(commit_percent)) begin
        bit [7:0] target = next_tag + 8'(urange(0, 2));
        commit(random_mode0(), random_mode1(), 1, target);
        if (chance(50)) begin
          reg_write(`TAK_R_MODE0, random_mode0());
          reg_write(`TAK_R_MODE1, random_mode1());
        end
      end
      ev = gen.random_event(next_tag, urange(0, planted_max), shadow1[15:0]);
      ev.word_gap_percent = 5;
      ev.word_gap_max = 4;
      send(ev, cycle + urange(0, gap_max));
      next_tag++;
      while (queued_words() > 300) @(posedge clk);
    end
  endtask

  // Commit for the next event, only with the block idle
  task automatic commit_idle(bit [31:0] m0, bit [31:0] m1);
    wait_drained(50);
    commit(m0, m1, 0, 0);
  endtask

  // Reset, identity, tables, mode and run
  task automatic bring_up(int pattern_count, bit [31:0] m0, bit [31:0] m1, int timeout); /*verilator no_inline_task*/
    port_reset(8);
    expect_reg(`TAK_R_ID, `TAK_ID_VALUE, 32'hFFFF_FFFF, "ID");
    expect_reg(`TAK_R_BUILD, {8'h0, 16'(BANK_PATTERNS), 8'(NUM_BANKS)}, 32'h00FF_FFFF, "BUILD");
    expect_reg(`TAK_R_ACT_MODE0, `TAK_M0_RESET, 32'hFFFF_FFFF, "ACT_MODE0 after reset");
    expect_reg(`TAK_R_ACT_MODE1, `TAK_M1_RESET, 32'hFFFF_FFFF, "ACT_MODE1 after reset");
    expect_reg(`TAK_R_TIMEOUT, `TAK_TIMEOUT_RESET, 32'hFFFF_FFFF, "TIMEOUT after reset");
    expect_reg(`TAK_R_STATUS, 32'h1, 32'h0000_FF3F, "STATUS after reset");
    check_walk(reset_release_cycle, "bring_up");
    load_tables(pattern_count);
    reg_write(`TAK_R_TIMEOUT, timeout);
    commit(m0, m1, 0, 0);
    set_run(1);
  endtask

  function automatic bit [31:0] default_mode0();
    return mode0(8, 8'h0, 1, 1, 1, 1, 16, 0);
  endfunction

  // ------------------------------------------------------------------
  // End-of-test checks
  // ------------------------------------------------------------------
  // A register read against the model's value of it
  task automatic check_reg(bit [11:0] address, bit [31:0] mask, string name); /*verilator no_inline_task*/
    bit [31:0] value;
    bit [31:0] expected;
    int outcomes;
    reg_read(address, value);
    outcomes = tak_model_instances();
    if (tak_model_reg_check({20'h0, address}, value, mask, expected) == 0)
      sb.error($sformatf("%s reads %08x, model %08x (mask %08x)%s", name, value, expected, mask,
                         outcomes > 1 ? $sformatf(", no outcome of %0d matches", outcomes) : ""));
  endtask

  task automatic end_checks();
    bit [31:0] value;
    bit [31:0] model_status;
    wait_drained(400);

    check_reg(`TAK_R_STICKY, ~sb.sticky_ignore, "STICKY");
    if (sb.counters_valid)
      for (int k = 0; k < COUNTERS; k++) check_reg(12'(`TAK_R_COUNTER0 + 4 * k), 32'hFFFF_FFFF, $sformatf("COUNTER%0d", k));

    reg_read(`TAK_R_STATUS, value);
    model_status = tak_model_reg_read({20'h0, `TAK_R_STATUS});
    if (!value[0]) sb.error($sformatf("STATUS %08x: datapath not idle at the end", value));
    if (value[5:2] != 0) sb.error($sformatf("STATUS %08x: flush, load, check or spy busy at the end", value));
    if (value[1] != model_status[1] || value[15:8] != model_status[15:8])
      sb.error($sformatf("STATUS %08x, model %08x: commit pending or active generation", value, model_status));
    if (model_status[1] && value[23:16] != model_status[23:16])
      sb.error($sformatf("STATUS %08x, model %08x: pending generation", value, model_status));
    if (sb.any_end && value[31:24] != model_status[31:24])
      sb.error($sformatf("STATUS %08x, model %08x: expected tag", value, model_status));
    check_reg(`TAK_R_ACT_MODE0, 32'hFFFF_FFFF, "ACT_MODE0");
    check_reg(`TAK_R_ACT_MODE1, 32'hFFFF_FFFF, "ACT_MODE1");
    if (model_status[1]) begin
      check_reg(`TAK_R_PEND_MODE0, 32'hFFFF_FFFF, "PEND_MODE0");
      check_reg(`TAK_R_PEND_MODE1, 32'hFFFF_FFFF, "PEND_MODE1");
      check_reg(`TAK_R_COMMIT, 32'h3FF, "COMMIT");
    end
    check_reg(`TAK_R_COMMIT, tak_model_reg_read({20'h0, `TAK_R_COMMIT}) & 32'h400 ? 32'hFF00_07FF : 32'h7FF,
              "COMMIT");
    sb.check_commit_reads();
    check_reg(`TAK_R_TIMEOUT, 32'hFFFF, "TIMEOUT");
    check_reg(`TAK_R_MODE0, 32'hFFFF_FFFF, "MODE0");
    check_reg(`TAK_R_MODE1, 32'hFFFF_FFFF, "MODE1");
    check_reg(`TAK_R_CTRL, 32'h7, "CTRL");
    check_reg(`TAK_R_CHAIN, 32'hFFFF_FFFF, "CHAIN");
    check_reg(`TAK_R_CHAIN_TIMEOUT, 32'hFFFF_FFFF, "CHAIN_TIMEOUT");
    check_reg(`TAK_R_CHAIN_STATUS, 32'hFFFF_FFFF, "CHAIN_STATUS");
    // CHAIN_LEVEL is not compared, since the peak queue levels follow the cycle timing inside the
    // block, which the model does not know. The chain runs bound it where the stimulus fixes it.

    // irq follows the masked sticky flags
    reg_write(`TAK_R_IRQ_MASK, 32'hFFFF_FFFF);
    clocks(4);
    if (irq !== 1'(tak_model_irq()) && sb.sticky_ignore == 0)
      sb.error($sformatf("irq %0d with a full mask, model %0d", irq, tak_model_irq()));
    check_reg(`TAK_R_IRQ_MASK, 32'hFFFF_FFFF, "IRQ_MASK");
    reg_write(`TAK_R_IRQ_MASK, 32'h0);
    clocks(4);
    if (irq !== 1'b0) sb.error("irq set with an empty mask");
  endtask

  task automatic finish_test();
    $display("%s: %0d m_track words (%0d end-event words), %0d m_mon words, %0d cycles",
             test_name, sb.track_words, sb.end_words, sb.mon_words, cycle);
    if (sb.errors == 0) $display("TEST PASSED %s", test_name);
    else $fatal(1, "TEST FAILED %s: %0d errors", test_name, sb.errors);
    $finish;
  endtask

`include "tak_tests.svh"
`include "tak_tests_diag.svh"
`include "tak_cov.svh"
`include "tak_tests_cov.svh"
`include "tak_tests_cut.svh"
`include "tak_tests_track.svh"
`include "tak_tests_stress.svh"
`include "tak_tests_reset.svh"
`include "tak_tests_run.svh"
`include "tak_tests_stress2.svh"
`include "tak_tests_selftest.svh"
`include "tak_tests_chain.svh"
`include "tak_tests_stop.svh"
`include "tak_tests_stoprand.svh"
`include "tak_tests_ports.svh"
`include "tak_tests_forget.svh"
`include "tak_tests_stale.svh"
`include "tak_tests_stale_paths.svh"
`include "tak_tests_stale_probe.svh"
`include "tak_tests_review2.svh"
`include "tak_tests_push256.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("axi_limit=%d", axi_limit));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    tables = new();
    tables.num_banks = NUM_BANKS;
    tables.bank_patterns = BANK_PATTERNS;
    tables.clear();
    gen = new(tables);
    sb = new();
    void'($value$plusargs("report_limit=%d", sb.report_limit));
    void'($value$plusargs("fatal_limit=%d", sb.fatal_limit));
    sb.bank_limit = NUM_BANKS * BANK_PATTERNS;
    tak_model_resolve_external(1);
    tak_model_init(NUM_BANKS, BANK_PATTERNS);
    sb.port_reset();
    sb.verbose_commits = verbose;
    model_ready = 1;
    $display("test %s seed %0d", test_name, seed);
    if (test_name.substr(0, 3) == "cov_") run_cov_test(test_name);
    else if (test_name.substr(0, 4) == "diag_") run_diag_test(test_name);
    else if (test_name == "cut_order") test_cut_order();
    else if (stress2_test(test_name)) run_stress2_test(test_name);
    else if (track_test(test_name)) run_track_test(test_name);
    else if (stress_test(test_name)) run_stress_test(test_name);
    else if (reset_test(test_name)) run_reset_test(test_name);
    else if (run_test_name(test_name)) run_run_test(test_name);
    else if (selftest_test(test_name)) run_selftest_test(test_name);
    else if (chain_test(test_name)) run_chain_test(test_name);
    else if (stop_test(test_name)) run_stop_test(test_name);
    else if (stoprand_test(test_name)) test_stop_random();
    else if (ports_test(test_name)) run_ports_test(test_name);
    else if (forget_test(test_name)) run_forget_test(test_name);
    else if (stale_test(test_name)) run_stale_test(test_name);
    else if (path_test(test_name)) run_path_test(test_name);
    else if (test_name == "stale_stream") test_stale_stream();
    else if (split_test(test_name)) test_stale_tlast_split();
    else if (push256_test(test_name)) test_stale_push(test_name);
    else run_test(test_name);
    end_checks();
    finish_test();
  end

endmodule
