// Reset from an unknown state, for the RTL and the synthesized netlist in Icarus
`timescale 1ns / 1ps

module tb_reset_x #(
    parameter NUM_BANKS     = 1,
    parameter BANK_PATTERNS = 512
);

  localparam LAYERS = 8;
  localparam BURSTS = 5;
  localparam MAX_WORDS = 128;
  localparam MAX_TRACK = 1024;
  localparam MAX_MON = 512;
  localparam MAX_LOAD = 256;
  localparam CHECK_CYCLES = 1000;
  localparam WATCHDOG_CYCLES = 40000;
  localparam RESPONSE_CYCLES = 64;
  localparam IRQ_CYCLES = 8;
  localparam STALL_CYCLES = 64;
  localparam RUN_SETTLE_CYCLES = 8;
  localparam TEXT_BITS = 8 * 200;
  localparam PATH_BITS = 8 * 1024;

  // register offsets
  localparam [11:0] ID_OFFSET = 12'h000;
  localparam [11:0] BUILD_OFFSET = 12'h004;
  localparam [11:0] CTRL_OFFSET = 12'h008;
  localparam [11:0] STATUS_OFFSET = 12'h00C;
  localparam [11:0] STICKY_OFFSET = 12'h010;
  localparam [11:0] IRQ_MASK_OFFSET = 12'h014;
  localparam [11:0] MODE0_OFFSET = 12'h020;
  localparam [11:0] COMMIT_OFFSET = 12'h028;
  localparam [11:0] SIZES_OFFSET = 12'h02C;
  localparam [11:0] ACT_MODE0_OFFSET = 12'h038;
  localparam [11:0] CHECK_WORD_OFFSET = 12'h080;
  localparam [11:0] CHECK_CTRL_OFFSET = 12'h0A0;
  localparam [11:0] CHECK_STATUS_OFFSET = 12'h0A4;
  localparam [11:0] CHECK_RESULT_OFFSET = 12'h0A8;
  localparam [11:0] COUNTER_OFFSET = 12'h100;
  localparam COUNTERS = 23;

  // expected register values
  localparam [31:0] ID_VALUE = 32'h5441_4B12;
  localparam [31:0] BUILD_VALUE = (BANK_PATTERNS << 8) | NUM_BANKS;
  localparam [31:0] SIZES_VALUE = (256 << 20) | (256 << 8) | 8;
  localparam [31:0] UPSTREAM_FLAG = 32'h0000_0040;
  localparam [31:0] STICKY_ALL = 32'h000F_1FFF;
  localparam [31:0] FLUSHED_FLAG = 32'h0000_1000;
  localparam [31:0] CHECK_REFUSED = 32'h0004_0000;
  localparam [31:0] CHECK_DONE = 32'h0002_0000;
  localparam [31:0] CHECK_BUSY = 32'h0001_0000;
  localparam [31:0] RESULT_VALID = 32'h8000_0000;
  localparam [31:0] COPY_WALK = 32'h0000_0040;

  // copy walk after the port reset, N to N + 4 cycles
  localparam WALK_CYCLES = NUM_BANKS * BANK_PATTERNS;
  localparam WALK_SLACK = 4;

  // modes of the later bursts, as in the traffic generator
  localparam [31:0] MODE0_SHARE = 32'h0710_F007;
  localparam [31:0] MODE0_WIDE = 32'h0010_F007;

  // check-pattern run
  localparam [7:0] CHECK_MASK = 8'h0F;
  localparam [17:0] CHECK_WORD = 18'h00105;

  // marks file layout, shared with dv/gls/reset_x_traffic.c
  localparam MARK_MAGIC = 0;
  localparam MARK_HITS = 8;
  localparam MARK_TRACK = 48;
  localparam MARK_MON = 56;
  localparam MARK_LOAD = 64;
  localparam MARK_CHECK = 72;
  localparam MARK_SNAPSHOT = 96;
  localparam SNAPSHOT_WORDS = 32;
  localparam MARKS = MARK_SNAPSHOT + 3 * SNAPSHOT_WORDS;
  localparam [31:0] MAGIC = 32'h5441_4B58;

  // bursts
  localparam FIRST_BURST = 0;
  localparam SHARE_BURST = 1;
  localparam FLUSH_BURST = 2;
  localparam RESTART_BURST = 3;
  localparam LAST_BURST = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg [LAYERS*32-1:0] s_hit_tdata = 0;
  reg [LAYERS*8-1:0] s_hit_tuser = 0;
  reg [LAYERS-1:0] s_hit_tlast = 0;
  reg [LAYERS-1:0] s_hit_tvalid = 0;
  wire [LAYERS-1:0] s_hit_tready;
  wire [255:0] m_track_tdata;
  wire m_track_tlast;
  wire m_track_tvalid;
  reg m_track_tready = 1'b1;
  wire [31:0] m_mon_tdata;
  wire m_mon_tlast;
  wire m_mon_tvalid;
  reg m_mon_tready = 1'b1;
  reg [63:0] s_load_tdata = 0;
  reg s_load_tlast = 1'b0;
  reg s_load_tvalid = 1'b0;
  wire s_load_tready;
  reg [11:0] s_axil_awaddr = 0;
  reg s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata = 0;
  reg [3:0] s_axil_wstrb = 0;
  reg s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready = 1'b1;
  reg [11:0] s_axil_araddr = 0;
  reg s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready = 1'b1;
  wire irq;

  tak_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_hit_tdata   (s_hit_tdata),
      .s_hit_tuser   (s_hit_tuser),
      .s_hit_tlast   (s_hit_tlast),
      .s_hit_tvalid  (s_hit_tvalid),
      .s_hit_tready  (s_hit_tready),
      .m_track_tdata (m_track_tdata),
      .m_track_tlast (m_track_tlast),
      .m_track_tvalid(m_track_tvalid),
      .m_track_tready(m_track_tready),
      .m_mon_tdata   (m_mon_tdata),
      .m_mon_tlast   (m_mon_tlast),
      .m_mon_tvalid  (m_mon_tvalid),
      .m_mon_tready  (m_mon_tready),
      .s_load_tdata  (s_load_tdata),
      .s_load_tlast  (s_load_tlast),
      .s_load_tvalid (s_load_tvalid),
      .s_load_tready (s_load_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  // A synthesized netlist has lost the parameters, so TAK_NETLIST drops the override.
`ifndef TAK_NETLIST
  defparam dut.NUM_BANKS = NUM_BANKS, dut.BANK_PATTERNS = BANK_PATTERNS;
`endif

  // 360 MHz
  always #1.389 clk = ~clk;

  integer reset_cycles;
  integer reset_edges = 0;
  integer cycle = 0;
  integer read_wait = 0;
  integer read_accepted = 0;

  // Failure report
  task fail(input [TEXT_BITS-1:0] text);
    begin
      $display("FAIL tb_reset_x: %0s", text);
      $fatal(1);
    end
  endtask

  task check_known(input [8*16-1:0] port, input [7:0] value);
    reg [TEXT_BITS-1:0] text;
    begin
      if (^value === 1'bx) begin
        $sformat(text, "%0s = %b at cycle %0d", port, value, cycle);
        fail(text);
      end
    end
  endtask

  task check_low(input [8*16-1:0] port, input [7:0] value);
    reg [TEXT_BITS-1:0] text;
    begin
      if (value !== 8'd0) begin
        $sformat(text, "%0s = %b during reset, edge %0d", port, value, reset_edges);
        fail(text);
      end
    end
  endtask

  reg [TEXT_BITS-1:0] text_walk;

  // Control outputs, checked for 0 or 1 on every cycle from the end of reset:
  //   s_hit_tready[7:0], m_track_tvalid, m_track_tlast, m_mon_tvalid, m_mon_tlast,
  //   s_load_tready, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
  //   s_axil_rvalid, irq
  // Data outputs, left out because they may be X while their valid is low:
  //   m_track_tdata, m_mon_tdata, s_axil_rdata, s_axil_bresp, s_axil_rresp
  // We still check the data where a handshake qualifies it. Every response must be OKAY, the
  // register reads are compared with their expected values, and every word on m_track and m_mon
  // is compared in full with the word the reference model gives for it.
  always @(posedge clk) begin
    if (rst_n) begin
      check_known("s_hit_tready", s_hit_tready);
      check_known("m_track_tvalid", m_track_tvalid);
      check_known("m_track_tlast", m_track_tlast);
      check_known("m_mon_tvalid", m_mon_tvalid);
      check_known("m_mon_tlast", m_mon_tlast);
      check_known("s_load_tready", s_load_tready);
      check_known("s_axil_awready", s_axil_awready);
      check_known("s_axil_wready", s_axil_wready);
      check_known("s_axil_bvalid", s_axil_bvalid);
      check_known("s_axil_arready", s_axil_arready);
      check_known("s_axil_rvalid", s_axil_rvalid);
      check_known("irq", irq);
      if (cycle < WALK_CYCLES && s_load_tready === 1'b1) begin
        $sformat(text_walk, "s_load_tready high %0d cycles after the reset, during the copy walk",
                 cycle);
        fail(text_walk);
      end
      if (s_axil_arvalid && s_axil_arready === 1'b1) read_accepted = cycle;
      cycle = cycle + 1;
    end else begin
      // One reset edge has passed, so the reset values must show.
      if (reset_edges > 0) begin
        check_low("s_hit_tready", s_hit_tready);
        check_low("m_track_tvalid", m_track_tvalid);
        check_low("m_mon_tvalid", m_mon_tvalid);
        check_low("s_load_tready", s_load_tready);
        check_low("s_axil_awready", s_axil_awready);
        check_low("s_axil_wready", s_axil_wready);
        check_low("s_axil_bvalid", s_axil_bvalid);
        check_low("s_axil_arready", s_axil_arready);
        check_low("s_axil_rvalid", s_axil_rvalid);
        check_low("irq", irq);
      end
      reset_edges = reset_edges + 1;
    end
  end

  // Forced X, to show that the check fails
  integer force_cycle;
  initial begin
    if ($value$plusargs("force_x=%d", force_cycle)) begin
      wait (cycle == force_cycle);
      @(negedge clk);
      force m_track_tvalid = 1'bx;
      @(negedge clk);
      release m_track_tvalid;
    end
  end

  // AXI4-Lite master
  task axil_read(input [11:0] address, output [31:0] data);
    integer waited;
    reg [TEXT_BITS-1:0] text;
    begin
      s_axil_araddr  <= address;
      s_axil_arvalid <= 1'b1;
      waited = 0;
      @(posedge clk);
      while (s_axil_arready !== 1'b1) begin
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) begin
          $sformat(text, "no arready for read of 0x%03h by cycle %0d", address, cycle);
          fail(text);
        end
        @(posedge clk);
      end
      read_wait = waited;
      s_axil_arvalid <= 1'b0;
      waited = 0;
      @(posedge clk);
      while (s_axil_rvalid !== 1'b1) begin
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) begin
          $sformat(text, "no rvalid for read of 0x%03h by cycle %0d", address, cycle);
          fail(text);
        end
        @(posedge clk);
      end
      data = s_axil_rdata;
      if (s_axil_rresp !== 2'b00) begin
        $sformat(text, "rresp %b for read of 0x%03h at cycle %0d", s_axil_rresp, address, cycle);
        fail(text);
      end
    end
  endtask

  task axil_write(input [11:0] address, input [31:0] data, input [3:0] strobe);
    integer waited;
    reg address_done;
    reg data_done;
    reg [TEXT_BITS-1:0] text;
    begin
      s_axil_awaddr  <= address;
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= data;
      s_axil_wstrb   <= strobe;
      s_axil_wvalid  <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      waited = 0;
      while (!(address_done && data_done)) begin
        @(posedge clk);
        if (!address_done && s_axil_awready === 1'b1) begin
          address_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (!data_done && s_axil_wready === 1'b1) begin
          data_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) begin
          $sformat(text, "write of 0x%03h not accepted by cycle %0d", address, cycle);
          fail(text);
        end
      end
      waited = 0;
      @(posedge clk);
      while (s_axil_bvalid !== 1'b1) begin
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) begin
          $sformat(text, "no bvalid for write of 0x%03h by cycle %0d", address, cycle);
          fail(text);
        end
        @(posedge clk);
      end
      if (s_axil_bresp !== 2'b00) begin
        $sformat(text, "bresp %b for write of 0x%03h at cycle %0d", s_axil_bresp, address, cycle);
        fail(text);
      end
    end
  endtask

  task expect_read(input [11:0] address, input [31:0] expected, input [8*16-1:0] name);
    reg [31:0] data;
    reg [TEXT_BITS-1:0] text;
    begin
      axil_read(address, data);
      if (data !== expected) begin
        $sformat(text, "%0s read 0x%08h, expected 0x%08h, at cycle %0d", name, data, expected,
                 cycle);
        fail(text);
      end
    end
  endtask

  // Traffic and expected words, written by dv/gls/reset_x_traffic.c from the reference model
  reg [43:0] hit_words[0:LAYERS*MAX_WORDS-1];
  reg [259:0] track_words[0:MAX_TRACK-1];
  reg [35:0] mon_words[0:MAX_MON-1];
  reg [67:0] load_words[0:MAX_LOAD-1];
  reg [31:0] marks[0:MARKS-1];
  reg [PATH_BITS-1:0] traffic;
  reg [PATH_BITS-1:0] path;

  task read_traffic;
    begin
      if (!$value$plusargs("traffic=%s", traffic)) fail("no +traffic=DIR given");
      marks[MARK_MAGIC] = 0;
      $sformat(path, "%0s/marks.hex", traffic);
      $readmemh(path, marks);
      if (marks[MARK_MAGIC] !== MAGIC) fail("marks.hex missing or not of this testbench");
      $sformat(path, "%0s/hits.hex", traffic);
      $readmemh(path, hit_words);
      $sformat(path, "%0s/track.hex", traffic);
      $readmemh(path, track_words, 0, marks[MARK_TRACK+BURSTS-1] - 1);
      $sformat(path, "%0s/mon.hex", traffic);
      $readmemh(path, mon_words, 0, marks[MARK_MON+BURSTS-1] - 1);
      $sformat(path, "%0s/load.hex", traffic);
      $readmemh(path, load_words, 0, marks[MARK_LOAD+1] - 1);
    end
  endtask

  // Load driver, one beat per handshake up to load_limit
  integer load_position = 0;
  integer load_limit = 0;

  always @(posedge clk) begin
    if (s_load_tvalid && s_load_tready === 1'b1) load_position = load_position + 1;
    if (load_position < load_limit) begin
      s_load_tvalid <= 1'b1;
      s_load_tdata  <= load_words[load_position][63:0];
      s_load_tlast  <= load_words[load_position][64];
    end else begin
      s_load_tvalid <= 1'b0;
      s_load_tlast  <= 1'b0;
    end
  end

  // Run as the testbench last wrote it, and the load port, which must stay closed while run is
  // set. The check starts a few cycles after the CTRL write, because no delay from run to
  // s_load_tready is fixed.
  reg tb_run = 1'b0;
  integer run_set_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && tb_run && cycle > run_set_cycle + RUN_SETTLE_CYCLES && s_load_tready === 1'b1)
      fail("s_load_tready high with run set");
  end

  // Layer drivers, with a gap now and then between words
  integer send_position[0:LAYERS-1];
  integer send_limit[0:LAYERS-1];
  integer layer_index;
  integer entry;

  initial begin
    for (layer_index = 0; layer_index < LAYERS; layer_index = layer_index + 1) begin
      send_position[layer_index] = 0;
      send_limit[layer_index] = 0;
    end
  end

  always @(posedge clk) begin
    for (layer_index = 0; layer_index < LAYERS; layer_index = layer_index + 1) begin
      if (s_hit_tvalid[layer_index] && s_hit_tready[layer_index] === 1'b1)
        send_position[layer_index] = send_position[layer_index] + 1;
      entry = layer_index * MAX_WORDS + send_position[layer_index];
      if (s_hit_tvalid[layer_index] && s_hit_tready[layer_index] !== 1'b1) begin
        s_hit_tvalid[layer_index] <= 1'b1;
      end else if (send_position[layer_index] < send_limit[layer_index] &&
                   (cycle * 3 + layer_index) % 7 != 0) begin
        s_hit_tvalid[layer_index] <= 1'b1;
        s_hit_tdata[layer_index*32+:32] <= hit_words[entry][31:0];
        s_hit_tuser[layer_index*8+:8] <= hit_words[entry][39:32];
        s_hit_tlast[layer_index] <= hit_words[entry][40];
      end else begin
        s_hit_tvalid[layer_index] <= 1'b0;
      end
    end
  end

  // Both output ports stall now and then
  always @(posedge clk) begin
    m_track_tready <= cycle % 3 != 0;
    m_mon_tready   <= cycle % 4 != 1;
  end

  // Output monitors. Words up to the limit of the running burst must match the model's words in
  // order. Inside the flush window a port may instead close its open frame with a word that the
  // Flush section fixes, after which the rest of the window is skipped.
  integer track_index = 0;
  integer track_limit = 0;
  integer mon_index = 0;
  integer mon_limit = 0;
  integer window_track_end = 0;
  integer window_mon_end = 0;
  reg flush_sent = 1'b0;
  reg flush_done = 1'b0;
  reg track_open = 1'b0;
  reg mon_open = 1'b0;
  reg [7:0] track_open_tag;
  reg [7:0] mon_open_tag;
  integer mon_open_roads = 0;
  reg [31:0] window_sticky = 0;
  integer track_closed = 0;
  integer mon_closed = 0;
  integer track_cut = 0;
  integer mon_cut = 0;
  reg [255:0] closing_track;
  reg [31:0] closing_mon;
  reg [TEXT_BITS-1:0] monitor_text;
  integer scan;

  function [7:0] frame_generation(input integer from);
    integer index;
    begin
      frame_generation = 8'd0;
      for (index = window_track_end - 1; index >= from; index = index - 1) begin
        if (track_words[index][256]) frame_generation = track_words[index][15:8];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (flush_done && track_index < window_track_end) begin
      if (track_open) fail("m_track frame left open by the flush");
      track_cut   = track_index;
      track_index = window_track_end;
    end
    if (rst_n && m_track_tvalid === 1'b1 && m_track_tready) begin
      closing_track = 256'd0;
      closing_track[255] = 1'b1;
      closing_track[7:0] = track_open_tag;
      closing_track[15:8] = frame_generation(track_index);
      closing_track[47:16] = FLUSHED_FLAG;
      closing_track[79:48] = window_sticky | FLUSHED_FLAG;
      if (track_index >= track_limit) begin
        $sformat(monitor_text, "m_track word %h beyond the %0d expected, cycle %0d", m_track_tdata,
                 track_limit, cycle);
        fail(monitor_text);
      end else if ({m_track_tlast, m_track_tdata} === track_words[track_index][256:0]) begin
        if (m_track_tlast) begin
          if (track_index < window_track_end) window_sticky = m_track_tdata[79:48];
        end else if (!track_open) begin
          track_open_tag = m_track_tdata[233:226];
        end
        track_open  = !m_track_tlast;
        track_index = track_index + 1;
      end else if (flush_sent && track_open && track_index < window_track_end &&
                   m_track_tlast === 1'b1 && m_track_tdata === closing_track) begin
        track_open   = 1'b0;
        track_closed = track_closed + 1;
        track_cut    = track_index;
        track_index  = window_track_end;
      end else begin
        $sformat(monitor_text, "m_track word %0d tlast %b data %h, expected tlast %b data %h",
                 track_index, m_track_tlast, m_track_tdata, track_words[track_index][256],
                 track_words[track_index][255:0]);
        fail(monitor_text);
      end
    end
  end

  always @(posedge clk) begin
    if (flush_done && mon_index < window_mon_end) begin
      if (mon_open) fail("m_mon frame left open by the flush");
      mon_cut   = mon_index;
      mon_index = window_mon_end;
    end
    if (rst_n && m_mon_tvalid === 1'b1 && m_mon_tready) begin
      closing_mon = {2'd2, 8'd0, 1'b1, mon_open_roads[12:0], mon_open_tag};
      if (mon_index >= mon_limit) begin
        $sformat(monitor_text, "m_mon word %h beyond the %0d expected, cycle %0d", m_mon_tdata,
                 mon_limit, cycle);
        fail(monitor_text);
      end else if ({m_mon_tlast, m_mon_tdata} === mon_words[mon_index][32:0]) begin
        if (!mon_open) begin
          mon_open_tag   = m_mon_tdata[20:13];
          mon_open_roads = 0;
        end
        if (m_mon_tdata[31:30] == 2'd0) mon_open_roads = mon_open_roads + 1;
        mon_open  = !m_mon_tlast;
        mon_index = mon_index + 1;
      end else if (flush_sent && mon_open && mon_index < window_mon_end &&
                   m_mon_tlast === 1'b1 && m_mon_tdata === closing_mon) begin
        mon_open   = 1'b0;
        mon_closed = mon_closed + 1;
        mon_cut    = mon_index;
        mon_index  = window_mon_end;
      end else begin
        $sformat(monitor_text, "m_mon word %0d tlast %b data %h, expected tlast %b data %h",
                 mon_index, m_mon_tlast, m_mon_tdata, mon_words[mon_index][32],
                 mon_words[mon_index][31:0]);
        fail(monitor_text);
      end
    end
  end

  // Only the first burst carries upstream flags, so irq may only rise once that burst's words
  // have all been sent, and never after its flag is cleared.
  reg irq_window = 1'b0;

  always @(posedge clk) begin
    if (rst_n && irq === 1'b1 && !(irq_window && track_index >= marks[MARK_TRACK+FIRST_BURST]))
    begin
      $sformat(monitor_text, "irq high at cycle %0d, m_track word %0d", cycle, track_index);
      fail(monitor_text);
    end
  end

  task start_burst(input integer burst);
    integer layer;
    begin
      track_limit = marks[MARK_TRACK+burst];
      mon_limit   = marks[MARK_MON+burst];
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        send_limit[layer] = marks[MARK_HITS+burst*LAYERS+layer];
      end
    end
  endtask

  task wait_burst;
    reg [TEXT_BITS-1:0] text;
    begin
      while (track_index < track_limit || mon_index < mon_limit) begin
        if (cycle > WATCHDOG_CYCLES) begin
          $sformat(text, "%0d of %0d words on m_track, %0d of %0d on m_mon by cycle %0d",
                   track_index, track_limit, mon_index, mon_limit, cycle);
          fail(text);
        end
        @(posedge clk);
      end
    end
  endtask

  task wait_sent;
    integer layer;
    integer sent;
    begin
      sent = 0;
      while (!sent) begin
        if (cycle > WATCHDOG_CYCLES) fail("hit words not taken");
        sent = 1;
        for (layer = 0; layer < LAYERS; layer = layer + 1) begin
          if (send_position[layer] < send_limit[layer]) sent = 0;
        end
        @(posedge clk);
      end
    end
  endtask

  task wait_irq(input expected);
    integer waited;
    reg [TEXT_BITS-1:0] text;
    begin
      waited = 0;
      while (irq !== expected) begin
        waited = waited + 1;
        if (waited > IRQ_CYCLES) begin
          $sformat(text, "irq = %b, expected %b, at cycle %0d", irq, expected, cycle);
          fail(text);
        end
        @(posedge clk);
      end
    end
  endtask

  task write_ctrl(input [31:0] value);
    begin
      if (!value[0]) tb_run = 1'b0;
      axil_write(CTRL_OFFSET, value, 4'b0001);
      if (value[0] && !tb_run) run_set_cycle = cycle;
      tb_run = value[0];
    end
  endtask

  // Counters, STICKY, COMMIT and ACT_MODE0 against the model at a quiet point
  task check_snapshot(input integer index);
    integer base;
    integer k;
    reg [8*16-1:0] name;
    begin
      base = MARK_SNAPSHOT + index * SNAPSHOT_WORDS;
      for (k = 0; k < COUNTERS; k = k + 1) begin
        $sformat(name, "COUNTER%0d", k);
        expect_read(COUNTER_OFFSET + 4 * k, marks[base+k], name);
      end
      expect_read(STICKY_OFFSET, marks[base+COUNTERS], "STICKY");
      expect_read(COMMIT_OFFSET, marks[base+COUNTERS+1], "COMMIT");
      expect_read(ACT_MODE0_OFFSET, marks[base+COUNTERS+2], "ACT_MODE0");
    end
  endtask

  task wait_idle;
    reg [31:0] status;
    integer waited;
    begin
      waited = 0;
      status = 0;
      while (status[0] !== 1'b1) begin
        axil_read(STATUS_OFFSET, status);
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) fail("datapath not idle");
      end
    end
  endtask

  // Main sequence
  reg [31:0] value;
  reg [TEXT_BITS-1:0] text;
  integer layer;
  integer waited;
  integer index;
  integer stall_start;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    read_traffic;

    // Reset, released together with the first read. The tables are offered at once, so the copy
    // walk must hold them.
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    load_limit = marks[MARK_LOAD];
    expect_read(ID_OFFSET, ID_VALUE, "ID");
    $display("tb_reset_x: ID read accepted %0d cycles after reset", read_wait);
    expect_read(SIZES_OFFSET, SIZES_VALUE, "SIZES");
    expect_read(BUILD_OFFSET, BUILD_VALUE, "BUILD");

    // copy walk
    value = COPY_WALK;
    while (value[6] !== 1'b0) begin
      axil_read(STATUS_OFFSET, value);
      if (value[6] === 1'b0 && read_accepted < WALK_CYCLES) begin
        $sformat(text, "STATUS[6] clear on a read accepted %0d cycles after the reset, walk of %0d",
                 read_accepted, WALK_CYCLES);
        fail(text);
      end
      if (value[6] !== 1'b0 && read_accepted > WALK_CYCLES + WALK_SLACK) begin
        $sformat(text, "STATUS %08h on a read accepted %0d cycles after the reset, walk of %0d",
                 value, read_accepted, WALK_CYCLES);
        fail(text);
      end
    end
    $display("tb_reset_x: copy walk ended by cycle %0d, %0d patterns, %0d tables beats taken",
             read_accepted, WALK_CYCLES, load_position);

    while (load_position < load_limit) begin
      if (cycle > WATCHDOG_CYCLES) fail("tables not loaded");
      @(posedge clk);
    end
    wait_idle;

    // first burst in the reset modes, with the upstream interrupt
    axil_write(IRQ_MASK_OFFSET, UPSTREAM_FLAG, 4'b1111);
    write_ctrl(32'd1);
    irq_window = 1'b1;
    start_burst(FIRST_BURST);
    wait_burst;
    wait_irq(1'b1);
    axil_write(STICKY_OFFSET, UPSTREAM_FLAG, 4'b0001);
    wait_irq(1'b0);
    irq_window = 1'b0;

    // second burst after an untagged commit: recovery, bitmap words and track sharing
    axil_write(MODE0_OFFSET, MODE0_SHARE, 4'b1111);
    axil_write(COMMIT_OFFSET, 32'd0, 4'b0011);
    start_burst(SHARE_BURST);
    wait_burst;
    check_snapshot(0);

    // Flush under traffic. The flush is written once every word of the burst has been taken and
    // the first of its words has left on m_track, so the events in flight are cut somewhere in
    // their output, and each port sends a prefix of the model's words and may close its frame.
    axil_write(STICKY_OFFSET, STICKY_ALL, 4'b1111);
    axil_write(MODE0_OFFSET, MODE0_WIDE, 4'b1111);
    axil_write(COMMIT_OFFSET, 32'd0, 4'b0011);
    window_track_end = marks[MARK_TRACK+FLUSH_BURST];
    window_mon_end = marks[MARK_MON+FLUSH_BURST];
    window_sticky = 0;
    start_burst(FLUSH_BURST);
    wait_sent;
    waited = 0;
    while (track_index == marks[MARK_TRACK+SHARE_BURST]) begin
      waited = waited + 1;
      if (waited > WATCHDOG_CYCLES) fail("no m_track word of the flushed burst");
      @(posedge clk);
    end
    flush_sent = 1'b1;
    write_ctrl(32'd3);
    value  = 32'h2;
    waited = 0;
    while (value[1] !== 1'b0) begin
      axil_read(CTRL_OFFSET, value);
      waited = waited + 1;
      if (waited > RESPONSE_CYCLES * 4) fail("flush still busy");
    end
    repeat (16) @(posedge clk);
    flush_done = 1'b1;
    repeat (2) @(posedge clk);
    $display(
        "tb_reset_x: flush cut m_track after %0d of %0d words and m_mon after %0d of %0d%0s%0s",
        track_cut - marks[MARK_TRACK+SHARE_BURST], window_track_end - marks[MARK_TRACK+SHARE_BURST],
        mon_cut - marks[MARK_MON+SHARE_BURST], window_mon_end - marks[MARK_MON+SHARE_BURST],
        track_closed ? ", m_track frame closed" : "", mon_closed ? ", m_mon frame closed" : "");
    if (track_index != window_track_end || mon_index != window_mon_end)
      fail("flush window not left");
    axil_write(STICKY_OFFSET, STICKY_ALL, 4'b1111);
    write_ctrl(32'd5);

    // after the flush, at an unrelated tag
    start_burst(RESTART_BURST);
    wait_burst;
    check_snapshot(1);

    // a check start while running is refused and leaves even the mask as it was
    axil_write(CHECK_CTRL_OFFSET, {23'd0, 1'b1, CHECK_MASK}, 4'b0011);
    expect_read(CHECK_STATUS_OFFSET, CHECK_REFUSED, "CHECK_STATUS");
    expect_read(CHECK_CTRL_OFFSET, 32'd0, "CHECK_CTRL");

    // a load packet offered with run set must wait until run is cleared
    wait_idle;
    load_limit  = marks[MARK_LOAD+1];
    stall_start = cycle;
    while (cycle < stall_start + STALL_CYCLES) begin
      @(posedge clk);
      if (s_load_tready !== 1'b0 || load_position != marks[MARK_LOAD]) begin
        $sformat(text, "load taken with run set, tready %b, cycle %0d", s_load_tready, cycle);
        fail(text);
      end
    end
    write_ctrl(32'd0);
    while (load_position < load_limit) begin
      if (cycle > WATCHDOG_CYCLES) fail("pattern not loaded after run was cleared");
      @(posedge clk);
    end
    wait_idle;

    // check-pattern over the loaded patterns
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      axil_write(CHECK_WORD_OFFSET + 4 * layer, {14'd0, CHECK_WORD}, 4'b1111);
    end
    axil_write(CHECK_CTRL_OFFSET, {23'd0, 1'b1, CHECK_MASK}, 4'b0011);
    value  = CHECK_BUSY;
    waited = 0;
    while (value[16] !== 1'b0) begin
      axil_read(CHECK_STATUS_OFFSET, value);
      waited = waited + 1;
      if (waited > RESPONSE_CYCLES * 4) fail("check still busy");
    end
    expect_read(CHECK_STATUS_OFFSET, CHECK_DONE | marks[MARK_CHECK], "CHECK_STATUS");
    for (index = 0; index < marks[MARK_CHECK]; index = index + 1) begin
      expect_read(CHECK_RESULT_OFFSET, RESULT_VALID | marks[MARK_CHECK+1+index], "CHECK_RESULT");
    end
    expect_read(CHECK_RESULT_OFFSET, 32'd0, "CHECK_RESULT");

    // one more event, on the pattern that waited for run to clear
    write_ctrl(32'd1);
    start_burst(LAST_BURST);
    wait_burst;
    check_snapshot(2);

    while (cycle < CHECK_CYCLES) @(posedge clk);
    $display(
        "PASS tb_reset_x: %0d x %0d patterns, reset %0d cycles, %0d cycles checked, %0d m_track and %0d m_mon words",
        NUM_BANKS, BANK_PATTERNS, reset_cycles, cycle, track_index, mon_index);
    $finish;
  end

endmodule
