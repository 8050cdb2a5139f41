`include "tak_defs.vh"

// Road warrior. Each road's pattern words are read from a copy of the pattern
// bank and the road enters a ring of WINDOW slots (64 in the product), where it is
// compared in one cycle with every earlier road of its event that is still open. A
// road closes when its event ends or when WINDOW - 1 later roads have entered (the
// ring is then full), and the ring head leaves in order to the monitor stream with
// its dropped flag and, if kept, to comb with its words. Headers and trailers wait
// in a marker FIFO tagged with the road count at which they arrived, so they leave
// between the right roads.
module tak_rw #(
    parameter WINDOW        = `TAK_RW_WINDOW,
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_flush_next,
    output wire                        idle,
    output wire                        walk_busy,
    // Pattern copy write port
    input  wire                        pat_wr_en,
    input  wire [     `TAK_ROAD_W-1:0] pat_wr_addr,
    input  wire [  `TAK_PATTERN_W-1:0] pat_wr_data,
    // Copy read port of the self-test
    input  wire                        copy_rd_en,
    input  wire [     `TAK_ROAD_W-1:0] copy_rd_addr,
    output wire [  `TAK_PATTERN_W-1:0] copy_rd_data,
    // Roads from penc
    input  wire                        pe_valid,
    output wire                        pe_ready,
    input  wire [     `TAK_KIND_W-1:0] pe_kind,
    input  wire [`TAK_ROAD_ITEM_W-1:0] pe_data,
    // Kept roads to comb
    output wire                        rc_valid,
    input  wire                        rc_ready,
    output wire [     `TAK_KIND_W-1:0] rc_kind,
    output wire [`TAK_ROAD_ITEM_W-1:0] rc_data,
    // Every road to the monitor
    output wire                        rm_valid,
    input  wire                        rm_ready,
    output wire [     `TAK_KIND_W-1:0] rm_kind,
    output wire [`TAK_ROAD_ITEM_W-1:0] rm_data
);

  // Copy of dp_flush, registered here from its next value
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  wire dp_flush = dp_flush_reg;

  localparam ITEM_W = `TAK_KIND_W + `TAK_ROAD_ITEM_W;
  localparam IN_W = `TAK_KIND_W + `TAK_INFO_W;
  localparam PTR_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam SEQ_W = PTR_W + 1;
  localparam LWORD_W = `TAK_LWORD_W;
  localparam LAYERS = `TAK_LAYERS;
  localparam INFO_W = `TAK_INFO_W;
  localparam MARK_W = 1 + SEQ_W + INFO_W;
  localparam KEPT_W = 13;
  localparam integer WINDOW_COUNT = WINDOW;
  localparam [SEQ_W-1:0] RING_FULL = WINDOW_COUNT[SEQ_W-1:0];
  localparam integer PATTERNS = NUM_BANKS * BANK_PATTERNS;
  localparam WALK_W = `TAK_ST_COUNT_W;
  localparam [WALK_W-1:0] WALK_END = PATTERNS[WALK_W-1:0];

  // The ring pointers are the low bits of the road sequence numbers, so the window must be a
  // power of two (2 or more). Any other window names a module that does not exist, which stops
  // elaboration.
  generate
    if (WINDOW != (1 << PTR_W)) begin : g_window_check
      tak_rw_window_not_power_of_two u_window_check ();
    end
  endgenerate

  // The copy walk clears addresses 0 to PATTERNS - 1, which covers every pattern only when the
  // holes of the address space lie at or above PATTERNS. Other builds stop elaboration here.
  generate
    if (NUM_BANKS != 1 && BANK_PATTERNS != 512) begin : g_holes_check
      tak_selftest_needs_holes_at_top u_holes_check ();
    end
  endgenerate

  // Input buffer
  wire            in_valid;
  wire            in_ready;
  wire [IN_W-1:0] in_item;
  wire [     1:0] in_count;

  tak_fifo #(
      .WIDTH  (IN_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_in_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush),
      .s_valid(pe_valid),
      .s_ready(pe_ready),
      .s_data ({pe_kind, pe_data[INFO_W-1:0]}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data (in_item),
      .count  (in_count)
  );

  // Road items use only the low 20 bits, and headers and trailers the info width
  wire                      unused_pe_high = |pe_data[`TAK_ROAD_ITEM_W-1:INFO_W];
  wire [   `TAK_KIND_W-1:0] in_kind = in_item[IN_W-1-:`TAK_KIND_W];
  wire [        INFO_W-1:0] in_data = in_item[INFO_W-1:0];

  // Pattern word copy, read once per road
  wire                      s2_ready;
  wire                      in_pop = in_valid && s2_ready;
  wire [`TAK_PATTERN_W-1:0] ram_rd_data;

  assign in_ready = s2_ready;

  // Copy walk after the port reset. The rst_n term keeps the RAM still during the reset, also
  // from unknown flops. Busy clears one edge after the last write, so it lasts PATTERNS cycles.
  reg               walk_busy_reg;
  reg  [WALK_W-1:0] walk_addr_reg;
  wire              walk_wr = walk_busy_reg && rst_n && (walk_addr_reg != WALK_END);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= 1'b1;
      walk_addr_reg <= {WALK_W{1'b0}};
    end else if (walk_wr) begin
      walk_addr_reg <= walk_addr_reg + 1'b1;
    end else begin
      walk_busy_reg <= 1'b0;
    end
  end

  assign walk_busy = walk_busy_reg;

  // One port is enough. The walk runs while loads and starts are held and no pattern is enabled,
  // loads and the self-test need an idle datapath and hold each other off, and roads are read
  // only inside events.
  wire pat_rd_en = in_pop && (in_kind == `TAK_K_DATA);
  wire [`TAK_ROAD_W-1:0] ram_addr = walk_wr ? walk_addr_reg[`TAK_ROAD_W-1:0] :
      pat_wr_en ? pat_wr_addr : copy_rd_en ? copy_rd_addr : in_data[`TAK_RI_ROAD];

  tak_ram_1p #(
      .WIDTH (`TAK_PATTERN_W),
      .DEPTH (1 << `TAK_ROAD_W),
      .ADDR_W(`TAK_ROAD_W)
  ) u_pattern_ram (
      .clk    (clk),
      .en     (walk_wr || pat_wr_en || copy_rd_en || pat_rd_en),
      .wr     (walk_wr || pat_wr_en),
      .addr   (ram_addr),
      .wr_data(walk_wr ? {`TAK_PATTERN_W{1'b0}} : pat_wr_data),
      .rd_data(ram_rd_data)
  );

  assign copy_rd_data = ram_rd_data;

  // Stage 2: RAM read in flight
  reg                    s2_valid_reg;
  reg  [`TAK_KIND_W-1:0] s2_kind_reg;
  reg  [     INFO_W-1:0] s2_info_reg;
  wire                   s3_ready;

  assign s2_ready = !s2_valid_reg || s3_ready;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      s2_valid_reg <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_pop) begin
      s2_kind_reg <= in_kind;
      s2_info_reg <= in_data;
    end
  end

  // Stage 3: road under comparison
  reg                       s3_valid_reg;
  reg  [   `TAK_KIND_W-1:0] s3_kind_reg;
  reg  [        INFO_W-1:0] s3_info_reg;
  reg  [`TAK_PATTERN_W-1:0] s3_words_reg;
  wire                      s3_take;

  assign s3_ready = !s3_valid_reg || s3_take;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      s3_valid_reg <= 1'b0;
    end else if (s3_ready) begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg && s3_ready) begin
      s3_kind_reg  <= s2_kind_reg;
      s3_info_reg  <= s2_info_reg;
      s3_words_reg <= ram_rd_data;
    end
  end

  wire                      s3_is_road = (s3_kind_reg == `TAK_K_DATA);
  wire                      s3_is_trl = (s3_kind_reg == `TAK_K_TRL);
  wire [ `TAK_BITMAP_W-1:0] s3_bitmap = s3_info_reg[`TAK_RI_BITMAP];

  // Ring state
  reg  [`TAK_PATTERN_W-1:0] ring_words_reg                             [0:WINDOW-1];
  reg  [ `TAK_BITMAP_W-1:0] ring_bitmap_reg                            [0:WINDOW-1];
  reg  [   `TAK_ROAD_W-1:0] ring_road_reg                              [0:WINDOW-1];
  reg  [        WINDOW-1:0] ring_open_reg;
  reg  [        WINDOW-1:0] ring_dropped_reg;
  reg  [         SEQ_W-1:0] wr_seq_reg;
  reg  [         SEQ_W-1:0] rd_seq_reg;

  wire [         PTR_W-1:0] wr_ptr = wr_seq_reg[PTR_W-1:0];
  wire [         PTR_W-1:0] rd_ptr = rd_seq_reg[PTR_W-1:0];
  wire [         SEQ_W-1:0] ring_count = wr_seq_reg - rd_seq_reg;
  wire                      ring_empty = (ring_count == {SEQ_W{1'b0}});
  wire                      ring_full = (ring_count == RING_FULL);

  // Pairwise subset test against every open road
  wire [        WINDOW-1:0] new_in_old;
  wire [        WINDOW-1:0] old_dropped_by_new;
  wire [        WINDOW-1:0] compare_en;

  genvar j, l;
  generate
    for (j = 0; j < WINDOW; j = j + 1) begin : g_slot
      localparam [PTR_W-1:0] SLOT = j;
      wire [LAYERS-1:0] word_equal;
      for (l = 0; l < LAYERS; l = l + 1) begin : g_layer
        assign word_equal[l] = (ring_words_reg[j][LWORD_W*l+:LWORD_W] ==
                                s3_words_reg[LWORD_W*l+:LWORD_W]);
      end

      // The slot at wr_ptr is either empty or the head leaving at distance WINDOW
      assign compare_en[j] = ring_open_reg[j] && (wr_ptr != SLOT);
      assign new_in_old[j] = compare_en[j] && (&(~s3_bitmap | (ring_bitmap_reg[j] & word_equal)));
      assign old_dropped_by_new[j] = compare_en[j] &&
          (&(~ring_bitmap_reg[j] | (s3_bitmap & word_equal))) &&
          (ring_bitmap_reg[j] != s3_bitmap);
    end
  endgenerate

  wire              new_dropped = |new_in_old;

  // Marker FIFO for headers and trailers
  wire              mark_push;
  wire              mark_ready;
  wire              mark_valid;
  wire              mark_pop;
  wire [MARK_W-1:0] mark_item;
  wire [       3:0] mark_count;

  tak_fifo #(
      .WIDTH  (MARK_W),
      .DEPTH  (8),
      .COUNT_W(4)
  ) u_mark_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush),
      .s_valid(mark_push),
      .s_ready(mark_ready),
      .s_data ({s3_is_trl, wr_seq_reg, s3_info_reg}),
      .m_valid(mark_valid),
      .m_ready(mark_pop),
      .m_data (mark_item),
      .count  (mark_count)
  );

  wire              mark_is_trl = mark_item[MARK_W-1];
  wire [ SEQ_W-1:0] mark_seq = mark_item[INFO_W+:SEQ_W];
  wire [INFO_W-1:0] mark_info = mark_item[INFO_W-1:0];

  // Output selection
  wire              rc_fifo_ready;
  wire              rm_fifo_ready;
  wire              out_space = rc_fifo_ready && rm_fifo_ready;
  wire              mark_due = mark_valid && (mark_seq == rd_seq_reg);
  wire              head_closed = !ring_open_reg[rd_ptr] || ring_full;
  wire              head_pop = out_space && !mark_due && !ring_empty && head_closed;
  wire              head_dropped = ring_dropped_reg[rd_ptr];
  wire              road_write = s3_valid_reg && s3_is_road && (!ring_full || head_pop);

  assign mark_pop  = out_space && mark_due;
  assign mark_push = s3_valid_reg && !s3_is_road && mark_ready;
  assign s3_take   = road_write || mark_push;

  // Ring update
  integer k;
  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      wr_seq_reg    <= {SEQ_W{1'b0}};
      rd_seq_reg    <= {SEQ_W{1'b0}};
      ring_open_reg <= {WINDOW{1'b0}};
    end else begin
      if (head_pop) begin
        rd_seq_reg <= rd_seq_reg + 1'b1;
        ring_open_reg[rd_ptr] <= 1'b0;
      end
      if (mark_push && s3_is_trl) begin
        ring_open_reg <= {WINDOW{1'b0}};
      end
      if (road_write) begin
        wr_seq_reg <= wr_seq_reg + 1'b1;
        ring_open_reg[wr_ptr] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (road_write) begin
      for (k = 0; k < WINDOW; k = k + 1) begin
        if (old_dropped_by_new[k]) begin
          ring_dropped_reg[k] <= 1'b1;
        end
      end
      ring_dropped_reg[wr_ptr] <= new_dropped;
      ring_words_reg[wr_ptr]   <= s3_words_reg;
      ring_bitmap_reg[wr_ptr]  <= s3_bitmap;
      ring_road_reg[wr_ptr]    <= s3_info_reg[`TAK_RI_ROAD];
    end
  end

  // Kept road count of the event leaving
  reg [KEPT_W-1:0] kept_count_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      kept_count_reg <= {KEPT_W{1'b0}};
    end else if (mark_pop) begin
      kept_count_reg <= {KEPT_W{1'b0}};
    end else if (head_pop && !head_dropped) begin
      kept_count_reg <= kept_count_reg + 1'b1;
    end
  end

  // Output items
  reg [`TAK_KIND_W-1:0] out_kind;
  reg [`TAK_ROAD_ITEM_W-1:0] out_rc_data;
  reg [`TAK_ROAD_ITEM_W-1:0] out_rm_data;

  always @(*) begin
    out_rc_data = {`TAK_ROAD_ITEM_W{1'b0}};
    out_rm_data = {`TAK_ROAD_ITEM_W{1'b0}};
    if (mark_due) begin
      out_kind = mark_is_trl ? `TAK_K_TRL : `TAK_K_HDR;
      out_rc_data[INFO_W-1:0] = mark_info;
      if (mark_is_trl) begin
        out_rc_data[`TAK_T_ROADS_KEPT] = kept_count_reg;
      end
      out_rm_data = out_rc_data;
    end else begin
      out_kind = `TAK_K_DATA;
      out_rc_data[`TAK_RI_ROAD] = ring_road_reg[rd_ptr];
      out_rc_data[`TAK_RI_BITMAP] = ring_bitmap_reg[rd_ptr];
      out_rc_data[`TAK_RI_WORDS] = ring_words_reg[rd_ptr];
      out_rm_data[`TAK_RI_ROAD] = ring_road_reg[rd_ptr];
      out_rm_data[`TAK_RI_BITMAP] = ring_bitmap_reg[rd_ptr];
      out_rm_data[`TAK_RI_DROPPED] = head_dropped;
    end
  end

  wire              rc_push = mark_pop || (head_pop && !head_dropped);
  wire              rm_push = mark_pop || head_pop;

  // Output buffers
  wire [ITEM_W-1:0] rc_item;
  wire [ITEM_W-1:0] rm_item;
  wire [       1:0] rc_count;
  wire [       1:0] rm_count;

  tak_fifo #(
      .WIDTH  (ITEM_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_rc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush),
      .s_valid(rc_push),
      .s_ready(rc_fifo_ready),
      .s_data ({out_kind, out_rc_data}),
      .m_valid(rc_valid),
      .m_ready(rc_ready),
      .m_data (rc_item),
      .count  (rc_count)
  );

  tak_fifo #(
      .WIDTH  (ITEM_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_rm_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush),
      .s_valid(rm_push),
      .s_ready(rm_fifo_ready),
      .s_data ({out_kind, out_rm_data}),
      .m_valid(rm_valid),
      .m_ready(rm_ready),
      .m_data (rm_item),
      .count  (rm_count)
  );

  assign rc_kind = rc_item[ITEM_W-1-:`TAK_KIND_W];
  assign rc_data = rc_item[`TAK_ROAD_ITEM_W-1:0];
  assign rm_kind = rm_item[ITEM_W-1-:`TAK_KIND_W];
  assign rm_data = rm_item[`TAK_ROAD_ITEM_W-1:0];

  assign idle = (in_count == 2'd0) && !s2_valid_reg && !s3_valid_reg && ring_empty &&
      (mark_count == 4'd0) && (rc_count == 2'd0) && (rm_count == 2'd0);

endmodule

