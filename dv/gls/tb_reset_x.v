// Reset from an unknown state, for the RTL and the synthesized netlist in Icarus
`timescale 1ns / 1ps

module tb_reset_x #(
    parameter NUM_BANKS     = 1,
    parameter BANK_PATTERNS = 512
);

  localparam LAYERS = 8;
  localparam MAX_WORDS = 64;
  localparam CHECK_CYCLES = 1000;
  localparam WATCHDOG_CYCLES = 20000;
  localparam RESPONSE_CYCLES = 64;
  localparam IRQ_CYCLES = 8;
  localparam TEXT_BITS = 8 * 160;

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
  localparam [11:0] EVENTS_OFFSET = 12'h100;

  // expected register values
  localparam [31:0] ID_VALUE = 32'h5441_4B10;
  localparam [31:0] BUILD_VALUE = (BANK_PATTERNS << 8) | NUM_BANKS;
  localparam [31:0] SIZES_VALUE = (256 << 20) | (256 << 8) | 8;
  localparam [31:0] MODE0_BITMAP = 32'h0010_B008;
  localparam [31:0] UPSTREAM_FLAG = 32'h0000_0040;

  // loaded tables
  localparam [7:0] TARGET_PATTERN = 8'd0;
  localparam [7:0] TARGET_MODULE = 8'd1;
  localparam [7:0] TARGET_SECTOR = 8'd2;
  localparam [7:0] TARGET_CONSTANTS = 8'd3;
  localparam [11:0] ROAD_ADDRESS = 12'd3;
  localparam [15:0] SUPERSTRIP_BASE = 16'h0100;
  localparam [15:0] MATCH_COORDINATE = 16'd5;
  localparam [15:0] OTHER_COORDINATE = 16'd40;
  localparam [7:0] BAD_MODULE = 8'd7;

  // events
  localparam EVENTS = 8;
  localparam FIRST_BURST = 5;
  localparam EMPTY_EVENT = 2;
  localparam ERROR_EVENT = 3;
  localparam UPSTREAM_EVENT = 4;
  localparam [7:0] FIRST_TAG = 8'hFC;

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

  // Control outputs, checked for 0 or 1 on every cycle from the end of reset:
  //   s_hit_tready[7:0], m_track_tvalid, m_track_tlast, m_mon_tvalid, m_mon_tlast,
  //   s_load_tready, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
  //   s_axil_rvalid, irq
  // Data outputs, left out because they may be X while their valid is low:
  //   m_track_tdata, m_mon_tdata, s_axil_rdata, s_axil_bresp, s_axil_rresp
  // We still check the data where a handshake qualifies it. Every response must be OKAY, the
  // register reads are compared with their expected values, and the monitors below check the
  // type and tag of every word on m_track and m_mon.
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

  // Load packets
  task load_beat(input [63:0] data, input last);
    integer waited;
    reg [TEXT_BITS-1:0] text;
    begin
      s_load_tdata  <= data;
      s_load_tlast  <= last;
      s_load_tvalid <= 1'b1;
      waited = 0;
      @(posedge clk);
      while (s_load_tready !== 1'b1) begin
        waited = waited + 1;
        if (waited > RESPONSE_CYCLES) begin
          $sformat(text, "load beat not accepted by cycle %0d", cycle);
          fail(text);
        end
        @(posedge clk);
      end
      s_load_tvalid <= 1'b0;
      s_load_tlast  <= 1'b0;
    end
  endtask

  task load_header(input [7:0] target, input [15:0] address, input [15:0] count);
    begin
      load_beat({16'd0, count, address, 8'd0, target}, count == 0);
    end
  endtask

  // Every module 0 maps coordinate x to superstrip SUPERSTRIP_BASE + x, for x from 0 to 1023.
  task load_tables;
    integer layer;
    integer beat;
    reg [143:0] pattern;
    begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        load_header(TARGET_MODULE, layer * 256, 1);
        load_beat({10'd0, 1'b1, 1'b1, 16'd1024, SUPERSTRIP_BASE, 4'd0, 16'd0}, 1'b1);
      end

      load_header(TARGET_SECTOR, ROAD_ADDRESS, 1);
      load_beat(64'd0, 1'b1);

      // sector 0 gets an all-zero constant set
      load_header(TARGET_CONSTANTS, 0, 1);
      for (beat = 0; beat < 24; beat = beat + 1) load_beat(64'd0, beat == 23);

      pattern = {LAYERS{2'b00, SUPERSTRIP_BASE + MATCH_COORDINATE}};
      load_header(TARGET_PATTERN, ROAD_ADDRESS, 1);
      load_beat(pattern[63:0], 1'b0);
      load_beat(pattern[127:64], 1'b0);
      load_beat({48'd0, pattern[143:128]}, 1'b1);
    end
  endtask

  // Hit words per layer
  reg [31:0] word_data[0:LAYERS*MAX_WORDS-1];
  reg [7:0] word_tag[0:LAYERS*MAX_WORDS-1];
  reg word_last[0:LAYERS*MAX_WORDS-1];
  integer word_count[0:LAYERS-1];
  integer burst_words[0:LAYERS-1];
  integer expected_roads[0:EVENTS-1];
  integer expected_tracks[0:EVENTS-1];

  function [31:0] hit_word(input [7:0] module_id, input [15:0] coordinate);
    hit_word = {^{module_id, coordinate}, 7'd0, module_id, coordinate};
  endfunction

  function [31:0] end_word(input [7:0] flags);
    end_word = {^flags, 23'd0, flags};
  endfunction

  task add_word(input integer layer, input [31:0] data, input last, input [7:0] tag);
    begin
      word_data[layer*MAX_WORDS+word_count[layer]] = data;
      word_last[layer*MAX_WORDS+word_count[layer]] = last;
      word_tag[layer*MAX_WORDS+word_count[layer]] = tag;
      word_count[layer] = word_count[layer] + 1;
    end
  endtask

  // Every event but the empty one fires the road on every layer, and the layer with the
  // event's number gets a second matching hit, so the road gives two tracks.
  task build_events;
    integer event_index;
    integer layer;
    reg [7:0] tag;
    begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) word_count[layer] = 0;
      for (event_index = 0; event_index < EVENTS; event_index = event_index + 1) begin
        tag = FIRST_TAG + event_index;
        expected_roads[event_index] = event_index == EMPTY_EVENT ? 0 : 1;
        expected_tracks[event_index] = event_index == EMPTY_EVENT ? 0 : 2;
        for (layer = 0; layer < LAYERS; layer = layer + 1) begin
          if (event_index != EMPTY_EVENT) begin
            add_word(layer, hit_word(0, MATCH_COORDINATE), 1'b0, tag);
            if (layer == event_index) add_word(layer, hit_word(0, MATCH_COORDINATE), 1'b0, tag);
            if (layer == 1) add_word(layer, hit_word(0, OTHER_COORDINATE), 1'b0, tag);
            if (event_index == ERROR_EVENT && layer == 4)
              add_word(layer, hit_word(BAD_MODULE, MATCH_COORDINATE), 1'b0, tag);
            if (event_index == ERROR_EVENT && layer == 5)
              add_word(layer, hit_word(0, MATCH_COORDINATE) ^ 32'h8000_0000, 1'b0, tag);
          end
          if (event_index == UPSTREAM_EVENT && layer == 2)
            add_word(layer, end_word(8'h01), 1'b1, tag);
          else add_word(layer, end_word(8'h00), 1'b1, tag);
          if (event_index == FIRST_BURST - 1) burst_words[layer] = word_count[layer];
        end
      end
    end
  endtask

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
        s_hit_tdata[layer_index*32+:32] <= word_data[entry];
        s_hit_tuser[layer_index*8+:8] <= word_tag[entry];
        s_hit_tlast[layer_index] <= word_last[entry];
      end else begin
        s_hit_tvalid[layer_index] <= 1'b0;
      end
    end
  end

  // Output monitors
  integer track_events = 0;
  integer mon_events = 0;
  integer event_tracks = 0;
  integer event_roads = 0;
  integer expected_generation;
  reg [7:0] track_tag;
  reg [7:0] mon_tag;
  reg [TEXT_BITS-1:0] monitor_text;

  always @(posedge clk) begin
    track_tag = FIRST_TAG + track_events;
    if (rst_n && m_track_tvalid === 1'b1 && m_track_tready) begin
      if (track_events >= EVENTS) begin
        $sformat(monitor_text, "m_track word after the last event at cycle %0d", cycle);
        fail(monitor_text);
      end
      expected_generation = track_events < FIRST_BURST ? 0 : 1;
      if (m_track_tlast) begin
        if (m_track_tdata[255] !== 1'b1 || m_track_tdata[7:0] !== track_tag ||
            m_track_tdata[15:8] !== expected_generation) begin
          $sformat(monitor_text,
                   "m_track end word type %b tag %h gen %0d, expected tag %h gen %0d, cycle %0d",
                   m_track_tdata[255], m_track_tdata[7:0], m_track_tdata[15:8], track_tag,
                   expected_generation, cycle);
          fail(monitor_text);
        end
        if (event_tracks != expected_tracks[track_events]) begin
          $sformat(monitor_text, "event 0x%02h sent %0d tracks, expected %0d, at cycle %0d",
                   track_tag, event_tracks, expected_tracks[track_events], cycle);
          fail(monitor_text);
        end
        event_tracks = 0;
        track_events = track_events + 1;
      end else begin
        if (m_track_tdata[255] !== 1'b0 || m_track_tdata[233:226] !== track_tag ||
            m_track_tdata[11:0] !== ROAD_ADDRESS) begin
          $sformat(
              monitor_text,
              "m_track track word type %b tag %h road %0d, expected tag %h road %0d, cycle %0d",
              m_track_tdata[255], m_track_tdata[233:226], m_track_tdata[11:0], track_tag,
              ROAD_ADDRESS, cycle);
          fail(monitor_text);
        end
        event_tracks = event_tracks + 1;
      end
    end
  end

  // With the bitmap enable of the second burst a bitmap word follows every road word.
  always @(posedge clk) begin
    mon_tag = FIRST_TAG + mon_events;
    if (rst_n && m_mon_tvalid === 1'b1 && m_mon_tready) begin
      if (mon_events >= EVENTS) begin
        $sformat(monitor_text, "m_mon word after the last event at cycle %0d", cycle);
        fail(monitor_text);
      end
      case (m_mon_tdata[31:30])
        2'd0: begin
          if (m_mon_tlast !== 1'b0 || m_mon_tdata[11:0] !== ROAD_ADDRESS ||
              m_mon_tdata[20:13] !== mon_tag || m_mon_tdata[12] !== 1'b0) begin
            $sformat(monitor_text,
                     "m_mon road word 0x%08h tlast %b, expected tag 0x%02h road %0d, at cycle %0d",
                     m_mon_tdata, m_mon_tlast, mon_tag, ROAD_ADDRESS, cycle);
            fail(monitor_text);
          end
          event_roads = event_roads + 1;
        end
        2'd1: begin
          if (m_mon_tlast !== 1'b0 || m_mon_tdata[7:0] !== 8'hFF || mon_events < FIRST_BURST) begin
            $sformat(monitor_text, "m_mon bitmap word 0x%08h tlast %b in event 0x%02h at cycle %0d",
                     m_mon_tdata, m_mon_tlast, mon_tag, cycle);
            fail(monitor_text);
          end
        end
        2'd2: begin
          if (m_mon_tlast !== 1'b1 || m_mon_tdata[7:0] !== mon_tag ||
              m_mon_tdata[20:8] !== event_roads || event_roads != expected_roads[mon_events]) begin
            $sformat(
                monitor_text,
                "m_mon end word %h tlast %b after %0d roads, expected tag %h, %0d roads, cycle %0d",
                m_mon_tdata, m_mon_tlast, event_roads, mon_tag, expected_roads[mon_events], cycle);
            fail(monitor_text);
          end
          event_roads = 0;
          mon_events  = mon_events + 1;
        end
        default: begin
          $sformat(monitor_text, "m_mon word 0x%08h of unknown type at cycle %0d", m_mon_tdata,
                   cycle);
          fail(monitor_text);
        end
      endcase
    end
  end

  // irq may only rise once the end-event word of the upstream event has been sent.
  always @(posedge clk) begin
    if (rst_n && irq === 1'b1 && track_events <= UPSTREAM_EVENT) begin
      $sformat(monitor_text, "irq high before the upstream event ended, at cycle %0d", cycle);
      fail(monitor_text);
    end
  end

  task wait_events(input integer count);
    reg [TEXT_BITS-1:0] text;
    begin
      while (track_events < count || mon_events < count) begin
        if (cycle > WATCHDOG_CYCLES) begin
          $sformat(text, "%0d of %0d end-event words on m_track, %0d on m_mon by cycle %0d",
                   track_events, count, mon_events, cycle);
          fail(text);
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

  // Main sequence
  reg [31:0] status;
  integer idle_wait;
  integer layer;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    build_events;

    // reset, released together with the first read
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    expect_read(ID_OFFSET, ID_VALUE, "ID");
    $display("tb_reset_x: ID read accepted %0d cycles after reset", read_wait);
    expect_read(SIZES_OFFSET, SIZES_VALUE, "SIZES");
    expect_read(BUILD_OFFSET, BUILD_VALUE, "BUILD");

    load_tables;
    idle_wait = 0;
    status = 0;
    while (status[0] !== 1'b1) begin
      axil_read(STATUS_OFFSET, status);
      idle_wait = idle_wait + 1;
      if (idle_wait > RESPONSE_CYCLES) fail("datapath not idle after the load");
    end

    // first burst with the reset mode set
    axil_write(IRQ_MASK_OFFSET, UPSTREAM_FLAG, 4'b1111);
    axil_write(CTRL_OFFSET, 32'd1, 4'b0001);
    for (layer = 0; layer < LAYERS; layer = layer + 1) send_limit[layer] <= burst_words[layer];
    wait_events(FIRST_BURST);
    wait_irq(1'b1);
    axil_write(STICKY_OFFSET, UPSTREAM_FLAG, 4'b0001);
    wait_irq(1'b0);

    // second burst after an untagged commit with the bitmap enabled
    axil_write(MODE0_OFFSET, MODE0_BITMAP, 4'b1111);
    axil_write(COMMIT_OFFSET, 32'd0, 4'b0011);
    for (layer = 0; layer < LAYERS; layer = layer + 1) send_limit[layer] <= word_count[layer];
    wait_events(EVENTS);
    expect_read(EVENTS_OFFSET, EVENTS, "EVENTS");

    while (cycle < CHECK_CYCLES) @(posedge clk);
    $display(
        "PASS tb_reset_x: %0d x %0d patterns, reset %0d cycles, %0d cycles checked, %0d events",
        NUM_BANKS, BANK_PATTERNS, reset_cycles, cycle, track_events);
    $finish;
  end

endmodule
