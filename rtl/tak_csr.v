`include "tak_defs.vh"

// Control and status registers on AXI4-Lite. It holds run, the flush
// sequencer, the shadow and pending mode sets with the generation counter,
// the sticky flags with the interrupt, and the event counters, which are
// updated from the trailer of each end-event word as it leaves the block
// and from the chain merge. Check-pattern lives in tak_csr_check, the bank
// self-test in tak_csr_selftest and the chain registers in tak_csr_chain,
// and a SPY_DATA read waits for tak_spy.
module tak_csr #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                     11:0] s_axil_awaddr,
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    input  wire [                     31:0] s_axil_wdata,
    input  wire [                      3:0] s_axil_wstrb,
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    output wire [                      1:0] s_axil_bresp,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    input  wire [                     11:0] s_axil_araddr,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    output wire [                     31:0] s_axil_rdata,
    output wire [                      1:0] s_axil_rresp,
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire                             irq,
    output wire                             run_next,
    output wire                             dp_flush_next,
    output wire                             flush_busy_next,
    output wire [                     15:0] timeout,
    output wire                             pend_valid,
    output wire                             pend_by_tag,
    output wire [           `TAK_TAG_W-1:0] pend_tag,
    output wire [                     31:0] pend_mode0,
    output wire [                     31:0] pend_mode1,
    output wire [           `TAK_GEN_W-1:0] pend_gen,
    input  wire                             pend_taken,
    input  wire [           `TAK_TAG_W-1:0] taken_tag,
    input  wire [                     31:0] act_mode0,
    input  wire [                     31:0] act_mode1,
    input  wire [           `TAK_GEN_W-1:0] act_gen,
    input  wire [           `TAK_TAG_W-1:0] expected_tag,
    input  wire                             dp_idle,
    input  wire                             mon_flush_busy,
    input  wire                             trk_flush_busy,
    output wire [         `TAK_FLAGS_W-1:0] sticky,
    input  wire                             ee_valid,
    input  wire [           `TAK_TRL_W-1:0] ee_trl,
    input  wire [                      3:0] idle_drops,
    input  wire                             load_open,
    input  wire                             load_flag_hole,
    input  wire                             load_flag_format,
    output wire                             load_allow,
    // check-pattern and the self-test
    input  wire                             next_ctx,
    output wire                             bank_held,
    output wire                             selftest_busy,
    output wire                             selftest_clear,
    output wire                             check_valid,
    output wire [          `TAK_KIND_W-1:0] check_kind,
    output wire [          `TAK_LAYERS-1:0] check_lane_valid,
    output wire [`TAK_LAYERS*`TAK_SL_W-1:0] check_data,
    input  wire                             check_road_valid,
    input  wire [          `TAK_ROAD_W-1:0] check_road,
    input  wire                             check_road_done,
    // pattern copy
    input  wire                             copy_walk_busy,
    output wire                             copy_rd_en,
    output wire [          `TAK_ROAD_W-1:0] copy_rd_addr,
    input  wire [       `TAK_PATTERN_W-1:0] copy_rd_data,
    // spy
    output wire [                     31:0] freeze_mask,
    output wire [                      3:0] spy_tap_sel,
    output wire                             spy_release,
    output wire                             spy_rd_req,
    output wire [                     15:0] spy_rd_pos,
    output wire [                      3:0] spy_rd_word,
    input  wire                             spy_rd_valid,
    input  wire [                     31:0] spy_rd_data,
    input  wire                             spy_frozen,
    input  wire [                      7:0] spy_fail_tag,
    input  wire                             spy_sel_wrapped,
    input  wire [                     15:0] spy_sel_next_pos,
    input  wire                             spy_sel_overwritten,
    input  wire                             spy_sel_missing,
    input  wire [                     15:0] spy_sel_fail_pos,
    // road chaining
    output wire                             run_start,
    output wire [            `TAK_CH_W-1:0] chain_setting,
    output wire [ `TAK_CHAIN_TIMEOUT_W-1:0] chain_timeout,
    output wire                             level_clear,
    input  wire                             chain_lost,
    input  wire                             chain_joined,
    input  wire                             chain_frame_open,
    input  wire [                     15:0] chain_local_peak,
    input  wire [                     15:0] chain_up_peak,
    input  wire [                      1:0] chain_drop_count,
    input  wire                             chain_idle_drop,
    // words accepted on m_mon
    input  wire                             mon_valid,
    input  wire [                     31:0] mon_data,
    input  wire                             mon_last,
    input  wire                             mon_upstream
);

  localparam FL_IDLE = 3'd0;
  localparam FL_PULSE = 3'd1;
  localparam FL_SETTLE = 3'd2;
  localparam FL_WAIT = 3'd3;
  localparam FL_END = 3'd4;

  localparam COUNTERS = `TAK_COUNTERS;
  localparam C_EVENTS = 0;
  localparam C_DROPPED = 1;
  localparam C_HITS = 2;
  localparam C_OUT_SECTOR = 3;
  localparam C_ROADS_FIRED = 4;
  localparam C_ROADS_KEPT = 5;
  localparam C_ROADS_UNFIT = 6;
  localparam C_COMBS = 7;
  localparam C_TRACKS = 8;
  localparam C_IDLE_DROPS = 9;
  localparam C_FLAG0 = 10;
  localparam C_CHAIN_DROPPED = `TAK_C_CHAIN_DROPPED;
  localparam C_CHAIN_IDLE_DROPS = `TAK_C_CHAIN_IDLE_DROPS;
  localparam C_CHAIN_ROADS = `TAK_C_CHAIN_ROADS;
  localparam C_CHAIN_FLAG0 = `TAK_C_CHAIN_FLAG0;

  localparam [31:0] MODE0_BITS = 32'h0FFF_FFFF;
  localparam [31:0] MODE1_BITS = 32'h01FF_FFFF;

  localparam [11:0] CHECK_WORD_BASE = `TAK_R_CHECK_WORD0;
  localparam CHECK_WORD_W = `TAK_LWORD_W;

  localparam [31:0] BUILD_VALUE = {8'd0, BANK_PATTERNS[15:0], NUM_BANKS[7:0]};

  localparam [31:0] LAYERS_VALUE = `TAK_LAYERS;
  localparam [31:0] SECTORS_VALUE = `TAK_SECTORS;
  localparam [31:0] HITS_VALUE = `TAK_HITS_PER_LAYER;

  integer i;

  // Run and the flush as seen here
  wire dp_flush;
  wire flush_busy;

  // AXI4-Lite write channel
  reg aw_full_reg;
  reg [11:2] aw_addr_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;

  // No transfer is taken or offered while the port reset is asserted, from its first cycle on
  assign s_axil_awready = !aw_full_reg && rst_n;
  assign s_axil_wready  = !w_full_reg && rst_n;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = 2'b00;

  wire write_fire = aw_full_reg && w_full_reg && !bvalid_reg;

  // The byte offset is not used, strobes select the bytes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_awaddr = s_axil_awaddr[1:0];
  wire [1:0] unused_araddr = s_axil_araddr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] write_addr = {aw_addr_reg, 2'b00};

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_fire) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_fire) begin
        w_full_reg <= 1'b0;
      end
      if (write_fire) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_reg <= s_axil_awaddr[11:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Byte lanes of the write
  wire [31:0] write_bytes = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };
  wire [31:0] write_set = w_data_reg & write_bytes;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] bytes;
    begin
      merge = (old_value & ~bytes) | (new_value & bytes);
    end
  endfunction

  wire write_ctrl = write_fire && (write_addr == `TAK_R_CTRL) && w_strb_reg[0];
  wire write_sticky = write_fire && (write_addr == `TAK_R_STICKY);
  wire write_commit = write_fire && (write_addr == `TAK_R_COMMIT) && (&w_strb_reg[1:0]);

  // Control and configuration registers
  reg run_reg;
  reg [31:0] irq_mask_reg;
  reg [31:0] freeze_mask_reg;
  reg [15:0] timeout_reg;
  reg [31:0] mode0_reg;
  reg [31:0] mode1_reg;

  wire [31:0] timeout_merged = merge({16'd0, timeout_reg}, w_data_reg, write_bytes);
  wire unused_timeout_high = |timeout_merged[31:16];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg         <= 1'b0;
      irq_mask_reg    <= 32'd0;
      freeze_mask_reg <= 32'd0;
      timeout_reg     <= `TAK_TIMEOUT_RESET;
      mode0_reg       <= `TAK_M0_RESET;
      mode1_reg       <= `TAK_M1_RESET;
    end else if (write_fire) begin
      case (write_addr)
        `TAK_R_CTRL:        run_reg <= w_strb_reg[0] ? w_data_reg[`TAK_CTRL_RUN] : run_reg;
        `TAK_R_IRQ_MASK:    irq_mask_reg <= merge(irq_mask_reg, w_data_reg, write_bytes);
        `TAK_R_FREEZE_MASK: freeze_mask_reg <= merge(freeze_mask_reg, w_data_reg, write_bytes);
        `TAK_R_TIMEOUT:     timeout_reg <= timeout_merged[15:0];
        `TAK_R_MODE0:       mode0_reg <= merge(mode0_reg, w_data_reg, write_bytes) & MODE0_BITS;
        `TAK_R_MODE1:       mode1_reg <= merge(mode1_reg, w_data_reg, write_bytes) & MODE1_BITS;
        default:            ;
      endcase
    end
  end

  assign timeout = timeout_reg;

  // Both pulse in the cycle a CTRL write that sets run takes effect, run_start only when run was
  // clear before the write
  reg  run_set_reg;
  reg  run_start_reg;
  wire run_starting = write_ctrl && w_data_reg[`TAK_CTRL_RUN] && !run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_set_reg   <= 1'b0;
      run_start_reg <= 1'b0;
    end else begin
      run_set_reg   <= write_ctrl && w_data_reg[`TAK_CTRL_RUN];
      run_start_reg <= run_starting;
    end
  end

  assign run_start = run_start_reg;

  // Idle as STATUS[0] shows it, and the gates of the loads and of both engines
  wire check_busy;
  wire status_idle = dp_idle && !flush_busy && !check_busy && !selftest_busy;
  wire start_allow = !run_reg && status_idle && !load_open && !copy_walk_busy;

  // Check-pattern registers
  reg [CHECK_WORD_W-1:0] check_word_reg[0:`TAK_LAYERS-1];
  reg [`TAK_LAYERS-1:0] check_mask_reg;
  reg check_refused_reg;
  wire check_done;
  wire [12:0] check_count;
  wire check_overflow;
  wire check_result_valid;
  wire [`TAK_ROAD_W-1:0] check_result_road;

  wire check_pop;
  wire write_check_word = write_fire && (write_addr[11:5] == CHECK_WORD_BASE[11:5]);
  wire [2:0] write_check_index = write_addr[4:2];
  wire write_check_ctrl = write_fire && (write_addr == `TAK_R_CHECK_CTRL);
  wire check_request = write_check_ctrl && w_strb_reg[1] && w_data_reg[`TAK_CHK_START];
  wire check_start = check_request && start_allow;
  wire [`TAK_LAYERS-1:0] check_start_mask = w_strb_reg[0] ? w_data_reg[`TAK_CHK_MASK] : check_mask_reg;
  wire [CHECK_WORD_W-1:0] check_word_bytes = write_bytes[CHECK_WORD_W-1:0];
  wire [CHECK_WORD_W-1:0] check_word_merged = (check_word_reg[write_check_index] & ~check_word_bytes) |
      (w_data_reg[CHECK_WORD_W-1:0] & check_word_bytes);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `TAK_LAYERS; i = i + 1) begin
        check_word_reg[i] <= {CHECK_WORD_W{1'b0}};
      end
      check_mask_reg    <= {`TAK_LAYERS{1'b0}};
      check_refused_reg <= 1'b0;
    end else begin
      if (write_check_word) begin
        check_word_reg[write_check_index] <= check_word_merged;
      end
      // A refused start leaves the mask as it was
      if (write_check_ctrl && !(check_request && !start_allow)) begin
        check_mask_reg <= check_start_mask;
      end
      if (check_start) begin
        check_refused_reg <= 1'b0;
      end else if (check_request) begin
        check_refused_reg <= 1'b1;
      end
    end
  end

  reg [`TAK_LAYERS*`TAK_SS_W-1:0] check_ss;
  always @(*) begin
    for (i = 0; i < `TAK_LAYERS; i = i + 1) begin
      check_ss[i*`TAK_SS_W+:`TAK_SS_W] = check_word_reg[i][`TAK_SS_W-1:0];
    end
  end

  wire check_tree_valid;
  wire [`TAK_KIND_W-1:0] check_tree_kind;
  wire [`TAK_LAYERS-1:0] check_tree_lane_valid;
  wire [`TAK_LAYERS*`TAK_SL_W-1:0] check_tree_data;

  tak_csr_check u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .start          (check_start),
      .start_mask     (check_start_mask),
      .words          (check_ss),
      .next_ctx       (next_ctx),
      .busy           (check_busy),
      .done           (check_done),
      .count          (check_count),
      .overflow       (check_overflow),
      .tree_valid     (check_tree_valid),
      .tree_kind      (check_tree_kind),
      .tree_lane_valid(check_tree_lane_valid),
      .tree_data      (check_tree_data),
      .road_valid     (check_road_valid),
      .road           (check_road),
      .road_done      (check_road_done),
      .result_pop     (check_pop),
      .result_valid   (check_result_valid),
      .result_road    (check_result_road)
  );

  // Bank self-test
  wire selftest_error;
  wire selftest_pop;
  wire [31:0] selftest_ctrl_value;
  wire [31:0] selftest_status_value;
  wire [31:0] selftest_errors_value;
  wire [31:0] selftest_record_value;
  wire selftest_tree_valid;
  wire [`TAK_KIND_W-1:0] selftest_tree_kind;
  wire [`TAK_LAYERS-1:0] selftest_tree_lane_valid;
  wire [`TAK_LAYERS*`TAK_SL_W-1:0] selftest_tree_data;

  tak_csr_selftest #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_selftest (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .run_set        (run_set_reg),
      .start_allow    (start_allow),
      .next_ctx       (next_ctx),
      .ctrl_write     (write_fire && (write_addr == `TAK_R_SELFTEST_CTRL)),
      .write_data     (w_data_reg),
      .write_strobe   (w_strb_reg),
      .record_pop     (selftest_pop),
      .ctrl_value     (selftest_ctrl_value),
      .status_value   (selftest_status_value),
      .errors_value   (selftest_errors_value),
      .record_value   (selftest_record_value),
      .busy           (selftest_busy),
      .error_flag     (selftest_error),
      .clear          (selftest_clear),
      .copy_rd_en     (copy_rd_en),
      .copy_rd_addr   (copy_rd_addr),
      .copy_rd_data   (copy_rd_data),
      .tree_valid     (selftest_tree_valid),
      .tree_kind      (selftest_tree_kind),
      .tree_lane_valid(selftest_tree_lane_valid),
      .tree_data      (selftest_tree_data),
      .road_valid     (check_road_valid),
      .road           (check_road),
      .road_done      (check_road_done)
  );

  // Beats of the busy engine to the bank
  assign check_valid      = selftest_busy ? selftest_tree_valid : check_tree_valid;
  assign check_kind       = selftest_busy ? selftest_tree_kind : check_tree_kind;
  assign check_lane_valid = selftest_busy ? selftest_tree_lane_valid : check_tree_lane_valid;
  assign check_data       = selftest_busy ? selftest_tree_data : check_tree_data;
  assign bank_held        = check_busy || selftest_busy;

  // Spy registers
  reg [3:0] spy_tap_reg;
  reg [`TAK_SPYA_W-1:0] spy_addr_reg;
  reg spy_release_reg;

  wire write_spy_ctrl = write_fire && (write_addr == `TAK_R_SPY_CTRL);
  wire write_spy_addr = write_fire && (write_addr == `TAK_R_SPY_ADDR);
  wire [31:0] spy_addr_merged = merge(
      {{(32 - `TAK_SPYA_W) {1'b0}}, spy_addr_reg}, w_data_reg, write_bytes
  );
  wire unused_spy_addr_high = |spy_addr_merged[31:`TAK_SPYA_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      spy_tap_reg     <= 4'd0;
      spy_addr_reg    <= {`TAK_SPYA_W{1'b0}};
      spy_release_reg <= 1'b0;
    end else begin
      if (write_spy_ctrl && w_strb_reg[0]) begin
        spy_tap_reg <= w_data_reg[`TAK_SPYC_TAP];
      end
      if (write_spy_addr) begin
        spy_addr_reg <= spy_addr_merged[`TAK_SPYA_W-1:0];
      end
      spy_release_reg <= write_spy_ctrl && w_strb_reg[1] && w_data_reg[`TAK_SPYC_RELEASE];
    end
  end

  assign freeze_mask = freeze_mask_reg;
  assign spy_tap_sel = spy_tap_reg;
  assign spy_release = spy_release_reg;
  assign spy_rd_pos  = spy_addr_reg[`TAK_SPYA_POS];
  assign spy_rd_word = spy_addr_reg[`TAK_SPYA_WORD];

  // Pending mode set
  reg pend_valid_reg;
  reg pend_by_tag_reg;
  reg [`TAK_TAG_W-1:0] pend_tag_reg;
  reg [31:0] pend_mode0_reg;
  reg [31:0] pend_mode1_reg;
  reg [`TAK_GEN_W-1:0] gen_reg;

  // A commit in the cycle the ingress takes the older set stays pending
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg  <= 1'b0;
      pend_by_tag_reg <= 1'b0;
      pend_tag_reg    <= {`TAK_TAG_W{1'b0}};
      pend_mode0_reg  <= `TAK_M0_RESET;
      pend_mode1_reg  <= `TAK_M1_RESET;
      gen_reg         <= {`TAK_GEN_W{1'b0}};
    end else if (write_commit) begin
      pend_valid_reg  <= 1'b1;
      pend_by_tag_reg <= w_data_reg[`TAK_CMT_BY_TAG];
      pend_tag_reg    <= w_data_reg[`TAK_CMT_TAG];
      pend_mode0_reg  <= mode0_reg;
      pend_mode1_reg  <= mode1_reg;
      gen_reg         <= gen_reg + 1'b1;
    end else if (pend_taken) begin
      pend_valid_reg <= 1'b0;
    end
  end

  // Event that took the last commit
  reg taken_reg;
  reg [`TAK_TAG_W-1:0] taken_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg     <= 1'b0;
      taken_tag_reg <= {`TAK_TAG_W{1'b0}};
    end else if (write_commit) begin
      taken_reg <= 1'b0;
    end else if (pend_taken) begin
      taken_reg     <= 1'b1;
      taken_tag_reg <= taken_tag;
    end
  end

  assign pend_valid = pend_valid_reg;
  assign pend_by_tag = pend_by_tag_reg;
  assign pend_tag = pend_tag_reg;
  assign pend_mode0 = pend_mode0_reg;
  assign pend_mode1 = pend_mode1_reg;
  assign pend_gen = gen_reg;

  // Flush sequencer. The end state keeps flush_busy for one more cycle after the wait, so that
  // its next value depends on our own flops only and every unit can register its copy.
  reg  [2:0] flush_state_reg;
  wire       flush_write = write_ctrl && w_data_reg[`TAK_CTRL_FLUSH];

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_state_reg <= FL_IDLE;
    end else begin
      case (flush_state_reg)
        FL_IDLE: begin
          if (flush_write) begin
            flush_state_reg <= FL_PULSE;
          end
        end
        FL_PULSE:  flush_state_reg <= FL_SETTLE;
        FL_SETTLE: flush_state_reg <= FL_WAIT;
        FL_WAIT: begin
          if (!mon_flush_busy && !trk_flush_busy && !selftest_busy) begin
            flush_state_reg <= FL_END;
          end
        end
        default:   flush_state_reg <= FL_IDLE;
      endcase
    end
  end

  assign dp_flush = (flush_state_reg == FL_PULSE);
  assign flush_busy = (flush_state_reg != FL_IDLE);
  assign load_allow = !run_reg && status_idle && !copy_walk_busy;

  // Next values of run, dp_flush and flush_busy for the copy that every unit registers, from our
  // own flops only. The port reset is left out, as every copy has its own.
  assign run_next = write_ctrl ? w_data_reg[`TAK_CTRL_RUN] : run_reg;
  assign dp_flush_next = (flush_state_reg == FL_IDLE) && flush_write;
  assign flush_busy_next = (flush_state_reg == FL_IDLE) ? flush_write : (flush_state_reg != FL_END);

  // Chain registers
  wire [31:0] chain_value;
  wire [31:0] chain_timeout_value;
  wire [31:0] chain_status_value;
  wire [31:0] chain_level_value;
  wire [`TAK_CHAIN_FAULTS-1:0] chain_faults;
  wire chain_road;

  tak_csr_chain u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .chain_write   (write_fire && (write_addr == `TAK_R_CHAIN)),
      .timeout_write (write_fire && (write_addr == `TAK_R_CHAIN_TIMEOUT)),
      .write_data    (w_data_reg),
      .write_bytes   (write_bytes),
      .run_starting  (run_starting),
      .chain_value   (chain_value),
      .timeout_value (chain_timeout_value),
      .status_value  (chain_status_value),
      .level_value   (chain_level_value),
      .lost          (chain_lost),
      .joined        (chain_joined),
      .frame_open    (chain_frame_open),
      .local_peak    (chain_local_peak),
      .up_peak       (chain_up_peak),
      .active_setting(chain_setting),
      .timeout       (chain_timeout),
      .mon_valid     (mon_valid),
      .mon_data      (mon_data),
      .mon_last      (mon_last),
      .mon_upstream  (mon_upstream),
      .faults        (chain_faults),
      .upstream_road (chain_road)
  );

  // Sticky flags, set wins over clear
  reg [`TAK_FLAGS_W-1:0] sticky_reg;
  reg [`TAK_FLAGS_W-1:0] sticky_set;
  reg irq_reg;

  always @(*) begin
    sticky_set = {`TAK_FLAGS_W{1'b0}};
    if (ee_valid) begin
      sticky_set = ee_trl[`TAK_T_FLAGS];
    end
    sticky_set[`TAK_F_LOAD_HOLE] = load_flag_hole;
    sticky_set[`TAK_F_LOAD_FORMAT] = load_flag_format;
    sticky_set[`TAK_F_CHECK_OVF] = check_overflow;
    sticky_set[`TAK_F_SELFTEST_ERR] = selftest_error;
    sticky_set[`TAK_F_CHAIN] = chain_faults;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {`TAK_FLAGS_W{1'b0}};
      irq_reg    <= 1'b0;
    end else begin
      if (write_sticky) begin
        sticky_reg <= (sticky_reg & ~write_set) | sticky_set;
      end else begin
        sticky_reg <= sticky_reg | sticky_set;
      end
      irq_reg <= |(sticky_reg & irq_mask_reg);
    end
  end

  assign sticky = sticky_reg;
  assign irq = irq_reg;

  // Event counters
  reg [31:0] counter_reg[0:COUNTERS-1];
  reg [31:0] counter_add[0:COUNTERS-1];
  wire counter_clear = write_ctrl && w_data_reg[`TAK_CTRL_CLEAR];

  assign level_clear = counter_clear;

  // Idle drops reach us two cycles after the port took the words. The counts
  // still on their way when a clear takes effect belong to words taken before
  // it, so they are discarded for the two cycles after the clear.
  reg [1:0] drops_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drops_clear_reg <= 2'b00;
    end else begin
      drops_clear_reg <= {drops_clear_reg[0], counter_clear};
    end
  end

  always @(*) begin
    for (i = 0; i < COUNTERS; i = i + 1) begin
      counter_add[i] = 32'd0;
    end
    if (ee_valid) begin
      counter_add[C_EVENTS]      = 32'd1;
      counter_add[C_DROPPED]     = {16'd0, ee_trl[`TAK_T_DROPPED]};
      counter_add[C_HITS]        = {20'd0, ee_trl[`TAK_T_HITS]};
      counter_add[C_OUT_SECTOR]  = {20'd0, ee_trl[`TAK_T_OUT_SECTOR]};
      counter_add[C_ROADS_FIRED] = {19'd0, ee_trl[`TAK_T_ROADS_FIRED]};
      counter_add[C_ROADS_KEPT]  = {19'd0, ee_trl[`TAK_T_ROADS_KEPT]};
      counter_add[C_ROADS_UNFIT] = {19'd0, ee_trl[`TAK_T_ROADS_UNFIT]};
      counter_add[C_COMBS]       = {16'd0, ee_trl[`TAK_T_COMBS]};
      counter_add[C_TRACKS]      = {16'd0, ee_trl[`TAK_T_TRACKS]};
      for (i = 0; i < `TAK_EVENT_FLAGS; i = i + 1) begin
        counter_add[C_FLAG0+i] = {31'd0, ee_trl[i]};
      end
    end
    if (drops_clear_reg == 2'b00) begin
      counter_add[C_IDLE_DROPS] = {28'd0, idle_drops};
    end
    counter_add[C_CHAIN_DROPPED] = {30'd0, chain_drop_count};
    counter_add[C_CHAIN_IDLE_DROPS] = {31'd0, chain_idle_drop};
    counter_add[C_CHAIN_ROADS] = {31'd0, chain_road};
    for (i = 0; i < `TAK_CHAIN_FAULTS; i = i + 1) begin
      counter_add[C_CHAIN_FLAG0+i] = {31'd0, chain_faults[i]};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < COUNTERS; i = i + 1) begin
      if (!rst_n || counter_clear) begin
        counter_reg[i] <= 32'd0;
      end else begin
        counter_reg[i] <= counter_reg[i] + counter_add[i];
      end
    end
  end

  // AXI4-Lite read channel
  reg rvalid_reg;
  reg [31:0] rdata_reg;
  reg [31:0] read_value;
  wire [11:0] read_addr = {s_axil_araddr[11:2], 2'b00};
  wire read_fire = s_axil_arvalid && s_axil_arready;
  localparam [11:0] COUNTER_BASE = `TAK_R_COUNTER0;
  wire counter_window = (read_addr[11:7] == COUNTER_BASE[11:7]);
  wire [4:0] counter_index = read_addr[6:2];
  wire check_word_window = (read_addr[11:5] == CHECK_WORD_BASE[11:5]);
  wire [2:0] check_word_index = read_addr[4:2];
  assign check_pop = read_fire && (read_addr == `TAK_R_CHECK_RESULT);
  assign selftest_pop = read_fire && (read_addr == `TAK_R_SELFTEST_RECORD);

  // A SPY_DATA read waits for the spy, and no other read is taken meanwhile
  reg  spy_wait_reg;
  reg  spy_req_reg;
  wire spy_read = read_fire && (read_addr == `TAK_R_SPY_DATA);

  assign s_axil_arready = !rvalid_reg && !spy_wait_reg && rst_n;
  assign s_axil_rvalid  = rvalid_reg && rst_n;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = 2'b00;

  always @(*) begin
    read_value = 32'd0;
    case (read_addr)
      `TAK_R_ID:              read_value = `TAK_ID_VALUE;
      `TAK_R_BUILD:           read_value = BUILD_VALUE;
      `TAK_R_CTRL:            read_value = {29'd0, 1'b0, flush_busy, run_reg};
      `TAK_R_STATUS: begin
        read_value = {
          expected_tag,
          gen_reg,
          act_gen,
          selftest_busy,
          copy_walk_busy,
          spy_frozen,
          check_busy,
          load_open,
          flush_busy,
          pend_valid_reg,
          status_idle
        };
      end
      `TAK_R_STICKY:          read_value = sticky_reg;
      `TAK_R_IRQ_MASK:        read_value = irq_mask_reg;
      `TAK_R_FREEZE_MASK:     read_value = freeze_mask_reg;
      `TAK_R_TIMEOUT:         read_value = {16'd0, timeout_reg};
      `TAK_R_MODE0:           read_value = mode0_reg;
      `TAK_R_MODE1:           read_value = mode1_reg;
      `TAK_R_COMMIT: begin
        read_value = {
          taken_tag_reg, 13'd0, taken_reg, pend_valid_reg, pend_by_tag_reg, pend_tag_reg
        };
      end
      `TAK_R_SIZES: begin
        read_value[`TAK_SZ_LAYERS]  = LAYERS_VALUE[7:0];
        read_value[`TAK_SZ_SECTORS] = SECTORS_VALUE[11:0];
        read_value[`TAK_SZ_HITS]    = HITS_VALUE[11:0];
      end
      `TAK_R_PEND_MODE0:      read_value = pend_mode0_reg;
      `TAK_R_PEND_MODE1:      read_value = pend_mode1_reg;
      `TAK_R_ACT_MODE0:       read_value = act_mode0;
      `TAK_R_ACT_MODE1:       read_value = act_mode1;
      `TAK_R_CHECK_CTRL:      read_value = {24'd0, check_mask_reg};
      `TAK_R_CHECK_STATUS: begin
        read_value = {13'd0, check_refused_reg, check_done, check_busy, 3'd0, check_count};
      end
      `TAK_R_CHECK_RESULT: begin
        read_value = {check_result_valid, 19'd0, check_result_valid ? check_result_road : 12'd0};
      end
      `TAK_R_SPY_CTRL: begin
        read_value = {spy_sel_next_pos, 6'd0, spy_sel_wrapped, 5'd0, spy_tap_reg};
      end
      `TAK_R_SPY_STATUS: begin
        read_value = {32{spy_frozen}} & {spy_sel_fail_pos, spy_fail_tag, 5'd0, spy_sel_missing,
                                         spy_sel_overwritten, spy_frozen};
      end
      `TAK_R_SPY_ADDR:        read_value = {{(32 - `TAK_SPYA_W) {1'b0}}, spy_addr_reg};
      `TAK_R_SELFTEST_CTRL:   read_value = selftest_ctrl_value;
      `TAK_R_SELFTEST_STATUS: read_value = selftest_status_value;
      `TAK_R_SELFTEST_ERRORS: read_value = selftest_errors_value;
      `TAK_R_SELFTEST_RECORD: read_value = selftest_record_value;
      `TAK_R_CHAIN:           read_value = chain_value;
      `TAK_R_CHAIN_TIMEOUT:   read_value = chain_timeout_value;
      `TAK_R_CHAIN_STATUS:    read_value = chain_status_value;
      `TAK_R_CHAIN_LEVEL:     read_value = chain_level_value;
      default: begin
        if (counter_window && ({27'd0, counter_index} < COUNTERS)) begin
          read_value = counter_reg[counter_index];
        end else if (check_word_window) begin
          read_value = {14'd0, check_word_reg[check_word_index]};
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg   <= 1'b0;
      spy_wait_reg <= 1'b0;
      spy_req_reg  <= 1'b0;
    end else begin
      if ((read_fire && !spy_read) || (spy_wait_reg && spy_rd_valid)) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
      if (spy_read) begin
        spy_wait_reg <= 1'b1;
      end else if (spy_rd_valid) begin
        spy_wait_reg <= 1'b0;
      end
      spy_req_reg <= spy_read;
    end
  end

  always @(posedge clk) begin
    if (spy_wait_reg && spy_rd_valid) begin
      rdata_reg <= spy_rd_data;
    end else if (read_fire) begin
      rdata_reg <= read_value;
    end
  end

  assign spy_rd_req = spy_req_reg;

endmodule
