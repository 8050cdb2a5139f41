`include "tak_defs.vh"

// Duplicate track removal. Up to two tracks a cycle are compared with every open
// track of their event in a 32-slot window of chi-square, bitmap and hit indices,
// while their words go to a 64-entry store of two RAM banks split by position parity.
// A track is final once 31 later tracks have entered or its trailer has arrived,
// and the store head then skips removed tracks and sends survivors and the
// end-event word through an output FIFO to the m_track register, which a flush
// leaves alone.
module tak_dedup (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      dp_flush_next,
    output wire                      idle,
    // Tracks from the fitter, item 0 older
    input  wire [               1:0] fd_valid,
    output wire [               1:0] fd_ready,
    input  wire [               3:0] fd_kind,
    input  wire [2*`TAK_TRACK_W-1:0] fd_data,
    // Track port
    output wire [  `TAK_TRACK_W-1:0] m_track_tdata,
    output wire                      m_track_tvalid,
    input  wire                      m_track_tready,
    output wire                      m_track_tlast,
    // Status and counters
    input  wire [  `TAK_FLAGS_W-1:0] sticky,
    output wire                      ee_valid,
    output wire [    `TAK_TRL_W-1:0] ee_trl,
    output wire                      trk_flush_busy
);

  localparam TRACK_W = `TAK_TRACK_W;
  // Trailer bit 143 is beyond every count field and is not carried
  localparam INFO_W = `TAK_TRL_W - 1;
  localparam WIN = `TAK_DEDUP_WINDOW;
  localparam WIN_PTR_W = 5;
  localparam STORE = 64;
  localparam STORE_PTR_W = 6;
  localparam SEQ_W = STORE_PTR_W + 1;
  localparam BANK_W = STORE_PTR_W - 1;
  localparam CHI2_W = `TAK_CHI2_W;
  localparam HIDX_W = `TAK_HIDX_W;
  localparam LAYERS = `TAK_LAYERS;
  localparam SHARE_W = 4;
  localparam COUNT_W = 16;
  localparam MARK_W = 1 + SEQ_W + INFO_W;
  localparam OUT_W = 1 + `TAK_GEN_W + `TAK_TAG_W + TRACK_W;
  localparam OUT_DEPTH = 4;
  localparam [SEQ_W-1:0] FINAL_AGE = WIN;

  // Flush copy, taken from the next-state value of the control register so that the broadcast
  // has a whole cycle to reach this unit
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Shared hit count of two tracks
  function [SHARE_W-1:0] shared_hits;
    input [LAYERS-1:0] bitmap_a;
    input [LAYERS*HIDX_W-1:0] hidx_a;
    input [LAYERS-1:0] bitmap_b;
    input [LAYERS*HIDX_W-1:0] hidx_b;
    integer i;
    begin
      shared_hits = {SHARE_W{1'b0}};
      for (i = 0; i < LAYERS; i = i + 1) begin
        if (bitmap_a[i] && bitmap_b[i] && (hidx_a[HIDX_W*i+:HIDX_W] == hidx_b[HIDX_W*i+:HIDX_W]))
        begin
          shared_hits = shared_hits + 1'b1;
        end
      end
    end
  endfunction

  // Input pair
  reg [1:0] pair_pend_reg;
  reg [3:0] pair_kind_reg;
  reg [2*TRACK_W-1:0] pair_data_reg;

  // Slot 0 always holds the older item, so the window compares read registers
  // directly. A lone item left in slot 1 moves down to slot 0.
  wire [`TAK_KIND_W-1:0] first_kind = pair_kind_reg[1:0];
  wire [TRACK_W-1:0] first_data = pair_data_reg[TRACK_W-1:0];
  wire [TRACK_W-1:0] second_data = pair_data_reg[2*TRACK_W-1:TRACK_W];
  wire first_valid = pair_pend_reg[0];
  wire first_is_track = (first_kind == `TAK_K_DATA);
  wire first_is_hdr = (first_kind == `TAK_K_HDR);
  wire first_is_trl = (first_kind == `TAK_K_TRL);
  wire pair_tracks = (pair_pend_reg == 2'b11) && (pair_kind_reg == {`TAK_K_DATA, `TAK_K_DATA});

  // Store occupancy
  reg [SEQ_W-1:0] wr_seq_reg;
  reg [SEQ_W-1:0] rd_seq_reg;
  wire [SEQ_W-1:0] store_count = wr_seq_reg - rd_seq_reg;
  wire room_one = (store_count < STORE);
  wire room_two = (store_count < STORE - 1);

  // Marker FIFO
  wire mark_ready;
  wire mark_valid;
  wire mark_pop;
  wire [MARK_W-1:0] mark_item;
  wire [3:0] mark_count;

  wire busy;
  wire take_two = !busy && pair_tracks && room_two;
  wire take_track = !busy && first_valid && first_is_track && (room_one || take_two);
  wire take_mark = !busy && first_valid && !first_is_track && mark_ready;
  wire take_first = take_track || take_mark;
  wire [1:0] pair_left = take_two ? 2'b00 : take_first ? {1'b0, pair_pend_reg[1]} : pair_pend_reg;
  wire pair_load = !busy && !dp_flush_reg && (pair_left == 2'b00);

  assign fd_ready = {pair_load, pair_load};

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      pair_pend_reg <= 2'b00;
    end else if (pair_load) begin
      pair_pend_reg <= fd_valid & {fd_valid[0], 1'b1};
    end else begin
      pair_pend_reg <= pair_left;
    end
  end

  always @(posedge clk) begin
    if (pair_load) begin
      pair_kind_reg <= fd_kind;
      pair_data_reg <= fd_data;
    end else if (take_first) begin
      pair_kind_reg[1:0] <= pair_kind_reg[3:2];
      pair_data_reg[TRACK_W-1:0] <= second_data;
    end
  end

  // Hit-sharing threshold of the event
  reg [SHARE_W-1:0] share_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      share_reg <= {SHARE_W{1'b0}};
    end else if (take_mark && first_is_hdr) begin
      share_reg <= first_data[`TAK_D_SHARE];
    end
  end

  // Window of open tracks
  reg  [       CHI2_W-1:0] win_chi2_reg                              [0:WIN-1];
  reg  [       LAYERS-1:0] win_bitmap_reg                            [0:WIN-1];
  reg  [LAYERS*HIDX_W-1:0] win_hidx_reg                              [0:WIN-1];
  reg  [          WIN-1:0] win_open_reg;
  reg  [          WIN-1:0] win_high_reg;
  reg  [        STORE-1:0] dropped_reg;

  wire [       CHI2_W-1:0] a_chi2 = first_data[`TAK_TK_CHI2];
  wire [       LAYERS-1:0] a_bitmap = first_data[`TAK_TK_BITMAP];
  wire [LAYERS*HIDX_W-1:0] a_hidx = first_data[`TAK_TK_HIDX];
  wire [       CHI2_W-1:0] b_chi2 = second_data[`TAK_TK_CHI2];
  wire [       LAYERS-1:0] b_bitmap = second_data[`TAK_TK_BITMAP];
  wire [LAYERS*HIDX_W-1:0] b_hidx = second_data[`TAK_TK_HIDX];

  wire [        SEQ_W-1:0] b_seq = wr_seq_reg + 1'b1;
  wire [    WIN_PTR_W-1:0] a_slot = wr_seq_reg[WIN_PTR_W-1:0];
  wire [    WIN_PTR_W-1:0] b_slot = b_seq[WIN_PTR_W-1:0];
  wire                     dedup_en = (share_reg != {SHARE_W{1'b0}});

  wire [          WIN-1:0] a_lost;
  wire [          WIN-1:0] b_lost;
  wire [          WIN-1:0] slot_lost;

  genvar j;
  generate
    for (j = 0; j < WIN; j = j + 1) begin : g_slot
      localparam [WIN_PTR_W-1:0] SLOT = j;
      // The slot that A or B overwrites is 32 positions away and not compared
      wire a_cmp = dedup_en && win_open_reg[j] && (a_slot != SLOT);
      wire b_cmp = a_cmp && take_two && (b_slot != SLOT);
      wire a_share = (shared_hits(
          a_bitmap, a_hidx, win_bitmap_reg[j], win_hidx_reg[j]
      ) >= share_reg);
      wire b_share = (shared_hits(
          b_bitmap, b_hidx, win_bitmap_reg[j], win_hidx_reg[j]
      ) >= share_reg);
      wire a_better = (a_chi2 < win_chi2_reg[j]);
      wire b_better = (b_chi2 < win_chi2_reg[j]);

      assign a_lost[j] = a_cmp && a_share && !a_better;
      assign b_lost[j] = b_cmp && b_share && !b_better;
      assign slot_lost[j] = (a_cmp && a_share && a_better) || (b_cmp && b_share && b_better);
    end
  endgenerate

  wire ab_share = dedup_en && take_two && (shared_hits(
      a_bitmap, a_hidx, b_bitmap, b_hidx
  ) >= share_reg);
  wire a_dropped = (|a_lost) || (ab_share && (b_chi2 < a_chi2));
  wire b_dropped = (|b_lost) || (ab_share && !(b_chi2 < a_chi2));

  // Removal bits by store position; a window slot maps to the store entry of its
  // position, whose top bit is kept per slot
  reg [STORE-1:0] dropped_next;
  integer k;
  always @(*) begin
    dropped_next = dropped_reg;
    for (k = 0; k < STORE; k = k + 1) begin
      if (slot_lost[k%WIN] && (win_high_reg[k%WIN] == (k >= WIN))) begin
        dropped_next[k] = 1'b1;
      end
    end
    dropped_next[wr_seq_reg[STORE_PTR_W-1:0]] = a_dropped;
    if (take_two) begin
      dropped_next[b_seq[STORE_PTR_W-1:0]] = b_dropped;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      win_open_reg <= {WIN{1'b0}};
    end else if (take_mark && first_is_trl) begin
      win_open_reg <= {WIN{1'b0}};
    end else if (take_track) begin
      win_open_reg[a_slot] <= 1'b1;
      if (take_two) begin
        win_open_reg[b_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_track) begin
      dropped_reg <= dropped_next;
      win_chi2_reg[a_slot] <= a_chi2;
      win_bitmap_reg[a_slot] <= a_bitmap;
      win_hidx_reg[a_slot] <= a_hidx;
      win_high_reg[a_slot] <= wr_seq_reg[STORE_PTR_W-1];
      if (take_two) begin
        win_chi2_reg[b_slot]   <= b_chi2;
        win_bitmap_reg[b_slot] <= b_bitmap;
        win_hidx_reg[b_slot]   <= b_hidx;
        win_high_reg[b_slot]   <= b_seq[STORE_PTR_W-1];
      end
    end
  end

  // Track store, even positions in bank 0 and odd ones in bank 1
  wire                   a_bank = wr_seq_reg[0];
  wire [     BANK_W-1:0] a_addr = wr_seq_reg[STORE_PTR_W-1:1];
  wire [     BANK_W-1:0] b_addr = b_seq[STORE_PTR_W-1:1];
  wire                   read_en;
  wire [STORE_PTR_W-1:0] read_seq;
  wire [    TRACK_W-1:0] bank_rd_data                         [0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK = bank;
      wire a_here = (a_bank == BANK);
      tak_ram_1r1w #(
          .WIDTH (TRACK_W),
          .DEPTH (STORE / 2),
          .ADDR_W(BANK_W)
      ) u_store (
          .clk    (clk),
          .wr_en  (take_track && (a_here || take_two)),
          .wr_addr(a_here ? a_addr : b_addr),
          .wr_data(a_here ? first_data : second_data),
          .rd_en  (read_en && (read_seq[0] == BANK)),
          .rd_addr(read_seq[STORE_PTR_W-1:1]),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      wr_seq_reg <= {SEQ_W{1'b0}};
    end else if (take_track) begin
      wr_seq_reg <= wr_seq_reg + {{(SEQ_W - 2) {1'b0}}, take_two ? 2'd2 : 2'd1};
    end
  end

  // Markers, tagged with the position of the next track
  tak_fifo #(
      .WIDTH  (MARK_W),
      .DEPTH  (8),
      .COUNT_W(4)
  ) u_mark_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush_reg),
      .s_valid(take_mark),
      .s_ready(mark_ready),
      .s_data ({first_is_trl, wr_seq_reg, first_data[INFO_W-1:0]}),
      .m_valid(mark_valid),
      .m_ready(mark_pop),
      .m_data (mark_item),
      .count  (mark_count)
  );

  wire mark_is_trl = mark_item[MARK_W-1];
  wire [SEQ_W-1:0] mark_seq = mark_item[INFO_W+:SEQ_W];
  wire [INFO_W-1:0] mark_info = mark_item[INFO_W-1:0];

  // Store head: skip removed tracks, read one survivor or send one end-event word
  wire [SEQ_W-1:0] head1_seq = rd_seq_reg + 1'b1;
  wire mark_due = mark_valid && (mark_seq == rd_seq_reg);
  wire trl_ahead = mark_valid && mark_is_trl && !mark_due;
  wire mark_next = mark_valid && (mark_seq == head1_seq);
  wire [SEQ_W-1:0] head0_age = wr_seq_reg - rd_seq_reg;
  wire [SEQ_W-1:0] head1_age = wr_seq_reg - head1_seq;
  wire head0_final = (head0_age != {SEQ_W{1'b0}}) && (trl_ahead || (head0_age >= FINAL_AGE));
  wire             head1_final = head0_final && (head1_age != {SEQ_W{1'b0}}) && !mark_next &&
      (trl_ahead || (head1_age >= FINAL_AGE));
  wire head0_dropped = dropped_reg[rd_seq_reg[STORE_PTR_W-1:0]];
  wire head1_dropped = dropped_reg[head1_seq[STORE_PTR_W-1:0]];

  reg q_valid_reg;
  wire [2:0] out_count;
  wire credit = ({1'b0, out_count} + {3'b000, q_valid_reg}) < OUT_DEPTH;

  reg [1:0] head_step;
  reg head_read;
  reg head_read_second;
  always @(*) begin
    head_step = 2'd0;
    head_read = 1'b0;
    head_read_second = 1'b0;
    if (!mark_due && head0_final) begin
      if (head0_dropped) begin
        head_step = 2'd1;
        if (head1_final && head1_dropped) begin
          head_step = 2'd2;
        end else if (head1_final && credit) begin
          head_step = 2'd2;
          head_read = 1'b1;
          head_read_second = 1'b1;
        end
      end else if (credit) begin
        head_read = 1'b1;
        head_step = (head1_final && head1_dropped) ? 2'd2 : 2'd1;
      end
    end
  end

  wire ee_issue = mark_due && mark_is_trl && credit;
  assign mark_pop = mark_due && (!mark_is_trl || credit);
  assign read_en  = head_read;
  assign read_seq = head_read_second ? head1_seq[STORE_PTR_W-1:0] : rd_seq_reg[STORE_PTR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      rd_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      rd_seq_reg <= rd_seq_reg + {{(SEQ_W - 2) {1'b0}}, head_step};
    end
  end

  // Event being sent, TRACKS saturating at its top
  reg [`TAK_TAG_W-1:0] head_tag_reg;
  reg [`TAK_GEN_W-1:0] head_gen_reg;
  reg [   COUNT_W-1:0] track_count_reg;

  always @(posedge clk) begin
    if (mark_pop && !mark_is_trl) begin
      head_tag_reg <= mark_info[`TAK_D_TAG];
      head_gen_reg <= mark_info[`TAK_D_GEN];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      track_count_reg <= {COUNT_W{1'b0}};
    end else if (mark_pop) begin
      track_count_reg <= {COUNT_W{1'b0}};
    end else if (head_read && track_count_reg != {COUNT_W{1'b1}}) begin
      track_count_reg <= track_count_reg + 1'b1;
    end
  end

  // End-event word without its sticky field
  reg [TRACK_W-1:0] ee_word;
  reg [`TAK_TRL_W-2:0] ee_trl_fill;
  always @(*) begin
    ee_trl_fill = mark_info;
    ee_trl_fill[`TAK_T_TRACKS] = track_count_reg;
    ee_word = {TRACK_W{1'b0}};
    ee_word[`TAK_EE_TYPE] = 1'b1;
    ee_word[`TAK_EE_TAG] = head_tag_reg;
    ee_word[`TAK_EE_GEN] = head_gen_reg;
    ee_word[`TAK_EE_FLAGS] = ee_trl_fill[`TAK_T_FLAGS];
    ee_word[`TAK_EE_COUNTS] = ee_trl_fill[`TAK_T_COUNTS];
  end

  // RAM read stage
  reg                  q_ee_reg;
  reg                  q_bank_reg;
  reg [   TRACK_W-1:0] q_ee_word_reg;
  reg [`TAK_TAG_W-1:0] q_tag_reg;
  reg [`TAK_GEN_W-1:0] q_gen_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= head_read || ee_issue;
    end
  end

  always @(posedge clk) begin
    if (head_read || ee_issue) begin
      q_ee_reg      <= ee_issue;
      q_bank_reg    <= read_seq[0];
      q_ee_word_reg <= ee_word;
      q_tag_reg     <= head_tag_reg;
      q_gen_reg     <= head_gen_reg;
    end
  end

  wire [TRACK_W-1:0] q_data = q_ee_reg ? q_ee_word_reg : bank_rd_data[q_bank_reg];

  // Output FIFO
  wire               out_valid;
  wire               out_pop;
  // The credit check reserves FIFO space before a read is issued, so a push never
  // meets a full FIFO and its ready is not needed (checked by assertion).
  /* verilator lint_off UNUSEDSIGNAL */
  wire               out_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  OUT_W-1:0] out_item;

  tak_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(3)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (dp_flush_reg),
      .s_valid(q_valid_reg),
      .s_ready(out_ready),
      .s_data ({q_ee_reg, q_gen_reg, q_tag_reg, q_data}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_item),
      .count  (out_count)
  );

  wire                  out_last = out_item[OUT_W-1];
  wire [`TAK_GEN_W-1:0] out_gen = out_item[TRACK_W+`TAK_TAG_W+:`TAK_GEN_W];
  wire [`TAK_TAG_W-1:0] out_tag = out_item[TRACK_W+:`TAK_TAG_W];
  wire [   TRACK_W-1:0] out_data = out_item[TRACK_W-1:0];

  // Port register and flush closing
  reg                   tvalid_reg;
  reg                   tlast_reg;
  reg  [   TRACK_W-1:0] tdata_reg;
  reg                   frame_open_reg;
  reg  [`TAK_TAG_W-1:0] frame_tag_reg;
  reg  [`TAK_GEN_W-1:0] frame_gen_reg;
  reg                   flush_busy_reg;
  reg                   close_reg;

  wire                  port_free = !tvalid_reg || m_track_tready;
  wire                  close_word = flush_busy_reg && close_reg && port_free;
  wire                  port_load = out_valid && port_free && !dp_flush_reg && !flush_busy_reg;

  assign busy = flush_busy_reg;
  assign out_pop = port_load;
  assign ee_valid = m_track_tvalid && m_track_tready && tlast_reg;

  // Flags of an end-event word accepted in the same cycle are not yet in sticky
  wire [`TAK_FLAGS_W-1:0] sticky_now = sticky | (ee_valid ? tdata_reg[`TAK_EE_FLAGS] : {`TAK_FLAGS_W{1'b0}});

  reg [TRACK_W-1:0] port_word;
  always @(*) begin
    port_word = out_data;
    if (close_word) begin
      port_word = {TRACK_W{1'b0}};
      port_word[`TAK_EE_TYPE] = 1'b1;
      port_word[`TAK_EE_TAG] = frame_tag_reg;
      port_word[`TAK_EE_GEN] = frame_gen_reg;
      port_word[`TAK_EE_FLAGS] = {{(`TAK_FLAGS_W - 1) {1'b0}}, 1'b1} << `TAK_F_FLUSHED;
      port_word[`TAK_EE_STICKY] = sticky_now | port_word[`TAK_EE_FLAGS];
    end else if (out_last) begin
      port_word[`TAK_EE_STICKY] = sticky_now | out_data[`TAK_EE_FLAGS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      tlast_reg  <= 1'b0;
    end else if (port_load || close_word) begin
      tvalid_reg <= 1'b1;
      tlast_reg  <= close_word || out_last;
    end else if (m_track_tready) begin
      tvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (port_load || close_word) begin
      tdata_reg <= port_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_open_reg <= 1'b0;
    end else if (close_word || (port_load && out_last)) begin
      frame_open_reg <= 1'b0;
    end else if (port_load) begin
      frame_open_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (port_load && !out_last) begin
      frame_tag_reg <= out_tag;
      frame_gen_reg <= out_gen;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_busy_reg <= 1'b0;
      close_reg      <= 1'b0;
    end else if (dp_flush_reg) begin
      flush_busy_reg <= 1'b1;
      close_reg      <= frame_open_reg;
    end else if (flush_busy_reg) begin
      if (close_word) begin
        close_reg <= 1'b0;
      end else if (!close_reg && port_free) begin
        flush_busy_reg <= 1'b0;
      end
    end
  end

  assign m_track_tdata = tdata_reg;
  // The port is quiet from the first cycle of a reset, before the register clears
  assign m_track_tvalid = tvalid_reg && rst_n;
  assign m_track_tlast = tlast_reg;
  assign ee_trl = {1'b0, tdata_reg[`TAK_EE_COUNTS], tdata_reg[`TAK_EE_FLAGS]};
  assign trk_flush_busy = dp_flush_reg || flush_busy_reg;
  assign idle = (pair_pend_reg == 2'b00) && (store_count == {SEQ_W{1'b0}}) &&
      (mark_count == 4'd0) && !q_valid_reg && (out_count == 3'd0) && !tvalid_reg &&
      !flush_busy_reg;

endmodule
