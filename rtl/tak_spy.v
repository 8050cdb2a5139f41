// Spy buffers. Every tap (the eight layers at the ingress pop, m_mon, m_track and s_chain)
// records into its own circular buffer, one word per tap per cycle, through a register stage so
// that no datapath signal reaches a RAM or the event lists directly. A layer tap starts an event
// when the ingress moves to another event, and the port taps start one after a tlast. The first
// end-event word on m_track with a flag in FREEZE_MASK, or on m_mon with a chain fault in it,
// freezes every tap, and a release restarts them all from position 0.
`include "tak_defs.vh"

module tak_spy #(
    parameter DEPTH = 256
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Taps 0 to 7, words popped by the ingress
    input  wire [   `TAK_LAYERS-1:0] hit_valid,
    input  wire [`TAK_LAYERS*32-1:0] hit_data,
    input  wire [ `TAK_LAYERS*8-1:0] hit_tag,
    input  wire [   `TAK_LAYERS-1:0] hit_last,
    input  wire [ `TAK_LAYERS*8-1:0] hit_event,
    input  wire [   `TAK_LAYERS-1:0] hit_first,
    // Tap 8, beats accepted on m_mon
    input  wire                      mon_valid,
    input  wire [              31:0] mon_data,
    input  wire                      mon_last,
    // Tap 9, beats accepted on m_track
    input  wire                      trk_valid,
    input  wire [  `TAK_TRACK_W-1:0] trk_data,
    input  wire                      trk_last,
    // Tap 10, words accepted on s_chain
    input  wire                      chain_valid,
    input  wire [              31:0] chain_data,
    input  wire                      chain_last,
    // Control from the csr
    input  wire [              31:0] freeze_mask,
    input  wire [               3:0] tap_sel,
    input  wire                      spy_release,
    input  wire                      rd_req,
    input  wire [              15:0] rd_pos,
    input  wire [               3:0] rd_word,
    output wire                      rd_valid,
    output wire [              31:0] rd_data,
    // Status
    output wire                      frozen,
    output wire [               7:0] fail_tag,
    output wire                      sel_wrapped,
    output wire [              15:0] sel_next_pos,
    output wire                      sel_overwritten,
    output wire                      sel_missing,
    output wire [              15:0] sel_fail_pos
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam POS_W = 16;
  localparam EVENTS = 16;
  localparam TAPS = 11;
  localparam SEL_TAPS = 16;
  localparam TAP_MON = 8;
  localparam TAP_TRK = 9;
  localparam TAP_CHAIN = 10;
  localparam TAG_W = `TAK_TAG_W;
  localparam HIT_ENTRY_W = 32 + TAG_W + 1;
  localparam MON_ENTRY_W = 32 + 1;
  localparam TRK_ENTRY_W = `TAK_TRACK_W + 1;
  localparam CHAIN_ENTRY_W = 32 + 1;
  localparam [3:0] HIT_LAST_WORD = 4'd1;
  localparam [3:0] MON_LAST_WORD = 4'd1;
  localparam [3:0] TRK_LAST_WORD = 4'd8;
  localparam [3:0] CHAIN_LAST_WORD = 4'd1;
  // tlast sits at bit 8 of the last word of an entry, above the tag of taps 0 to 7
  localparam LAST_BIT = 8;
  localparam integer DEPTH_LIMIT = DEPTH;

  // Input stage
  reg [`TAK_LAYERS-1:0] hit_valid_reg;
  reg [`TAK_LAYERS*32-1:0] hit_data_reg;
  reg [`TAK_LAYERS*8-1:0] hit_tag_reg;
  reg [`TAK_LAYERS-1:0] hit_last_reg;
  reg [`TAK_LAYERS*8-1:0] hit_event_reg;
  reg [`TAK_LAYERS-1:0] hit_first_reg;
  reg mon_valid_reg;
  reg [31:0] mon_data_reg;
  reg mon_last_reg;
  reg trk_valid_reg;
  reg [`TAK_TRACK_W-1:0] trk_data_reg;
  reg trk_last_reg;
  reg trk_freeze_reg;
  reg mon_freeze_reg;
  reg chain_valid_reg;
  reg [31:0] chain_data_reg;
  reg chain_last_reg;
  reg release_reg;

  // Freeze state
  reg frozen_reg;
  reg [TAG_W-1:0] fail_tag_reg;
  reg frozen_seen_reg;

  // Status outputs
  reg frozen_out_reg;
  reg [TAG_W-1:0] fail_tag_out_reg;
  reg sel_wrapped_reg;
  reg [POS_W-1:0] sel_next_pos_reg;
  reg sel_overwritten_reg;
  reg sel_missing_reg;
  reg [POS_W-1:0] sel_fail_pos_reg;

  // Read pipeline
  reg read_frozen_reg;
  reg read_pending_reg;
  reg read_ok_reg;
  reg [3:0] read_tap_reg;
  reg [3:0] read_word_reg;
  reg rd_valid_reg;
  reg [31:0] rd_data_reg;

  // Freeze decode on the port beats
  wire [`TAK_FLAGS_W-1:0] trk_flags = trk_data[`TAK_EE_FLAGS];
  wire unused_flags = |{freeze_mask[31:`TAK_F_CHAIN_LSB+`TAK_CHAIN_FAULTS],
                        freeze_mask[`TAK_F_CHAIN_LSB-1:`TAK_EVENT_FLAGS],
                        trk_flags[31:`TAK_EVENT_FLAGS]};
  wire trk_flagged = trk_valid && trk_last && trk_data[`TAK_EE_TYPE] &&
      |(trk_flags[`TAK_EVENT_FLAGS-1:0] & freeze_mask[`TAK_EVENT_FLAGS-1:0]);
  wire mon_flagged = mon_valid && mon_last && (mon_data[`TAK_MON_TYPE] == `TAK_MON_T_END) &&
      |(mon_data[`TAK_ME_FAULTS] & freeze_mask[`TAK_F_CHAIN]);

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_valid_reg  <= {`TAK_LAYERS{1'b0}};
      mon_valid_reg  <= 1'b0;
      trk_valid_reg  <= 1'b0;
      chain_valid_reg <= 1'b0;
      trk_freeze_reg <= 1'b0;
      mon_freeze_reg <= 1'b0;
      release_reg    <= 1'b0;
    end else begin
      hit_valid_reg  <= hit_valid;
      mon_valid_reg  <= mon_valid;
      trk_valid_reg  <= trk_valid;
      chain_valid_reg <= chain_valid;
      trk_freeze_reg <= trk_flagged;
      mon_freeze_reg <= mon_flagged;
      release_reg    <= spy_release;
    end
  end

  always @(posedge clk) begin
    hit_data_reg <= hit_data;
    hit_tag_reg <= hit_tag;
    hit_last_reg <= hit_last;
    hit_event_reg <= hit_event;
    hit_first_reg <= hit_first;
    mon_data_reg <= mon_data;
    mon_last_reg <= mon_last;
    trk_data_reg <= trk_data;
    trk_last_reg <= trk_last;
    chain_data_reg <= chain_data;
    chain_last_reg <= chain_last;
  end

  // Freeze and release. The release goes through the input stage as well, so a release in
  // the cycle of the freezing beat meets it here and wins. When both ports freeze in one cycle,
  // the m_track word names the failing event.
  wire recording = !frozen_reg && !release_reg;
  wire freeze = recording && (trk_freeze_reg || mon_freeze_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_reg   <= 1'b0;
      fail_tag_reg <= {TAG_W{1'b0}};
    end else if (release_reg) begin
      frozen_reg <= 1'b0;
    end else if (freeze) begin
      frozen_reg   <= 1'b1;
      fail_tag_reg <= trk_freeze_reg ? trk_data_reg[`TAK_EE_TAG] : mon_data_reg[`TAK_ME_TAG];
    end
  end

  // Tap tags. Monitor words of every kind but the end-event word carry the tag in the road
  // word's place, and an s_chain word is named as received, whatever its parity.
  wire [TAG_W-1:0] mon_tag = (mon_data_reg[`TAK_MON_TYPE] == `TAK_MON_T_END) ?
      mon_data_reg[`TAK_ME_TAG] : mon_data_reg[`TAK_MR_TAG];
  wire [TAG_W-1:0] chain_tag = (chain_data_reg[`TAK_MON_TYPE] == `TAK_MON_T_END) ?
      chain_data_reg[`TAK_ME_TAG] : chain_data_reg[`TAK_MR_TAG];
  wire [TAG_W-1:0] trk_tag = trk_data_reg[`TAK_EE_TYPE] ? trk_data_reg[`TAK_EE_TAG] :
      trk_data_reg[`TAK_TK_TAG];

  // Event starts. A layer word starts an event when the ingress popped it for another event
  // than the word before, and an output word starts one after a tlast. The taps themselves
  // start an event at their first word after a reset or release.
  reg [`TAK_LAYERS*8-1:0] hit_prev_event_reg;
  reg mon_after_last_reg;
  reg trk_after_last_reg;
  reg chain_after_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_after_last_reg   <= 1'b1;
      trk_after_last_reg   <= 1'b1;
      chain_after_last_reg <= 1'b1;
    end else begin
      if (mon_valid_reg) begin
        mon_after_last_reg <= mon_last_reg;
      end
      if (trk_valid_reg) begin
        trk_after_last_reg <= trk_last_reg;
      end
      if (chain_valid_reg) begin
        chain_after_last_reg <= chain_last_reg;
      end
    end
  end

  reg [`TAK_LAYERS-1:0] hit_begin;
  integer k;
  always @(*) begin
    for (k = 0; k < `TAK_LAYERS; k = k + 1) begin
      hit_begin[k] = hit_first_reg[k] || (hit_event_reg[k*8+:8] != hit_prev_event_reg[k*8+:8]);
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < `TAK_LAYERS; k = k + 1) begin
      if (hit_valid_reg[k]) begin
        hit_prev_event_reg[k*8+:8] <= hit_event_reg[k*8+:8];
      end
    end
  end

  // Per-tap state, padded to every tap select
  wire [SEL_TAPS*ADDR_W-1:0] tap_next_pos;
  wire [SEL_TAPS-1:0] tap_wrapped;
  wire [SEL_TAPS-1:0] tap_found;
  wire [SEL_TAPS*ADDR_W-1:0] tap_fail_pos;
  wire [SEL_TAPS-1:0] tap_fail_lapped;
  wire [TAPS-1:0] tap_write;

  wire [`TAK_LAYERS*HIT_ENTRY_W-1:0] hit_read_entry;
  wire [MON_ENTRY_W-1:0] mon_read_entry;
  wire [TRK_ENTRY_W-1:0] trk_read_entry;
  wire [CHAIN_ENTRY_W-1:0] chain_read_entry;

  // A read request sees the frozen flag of the cycle before it, the cycle in which the csr took
  // the read. The RAMs are still held then, even in the cycle after a release.
  wire read = rd_req && read_frozen_reg;
  wire [SEL_TAPS-1:0] sel_onehot = {{(SEL_TAPS - 1) {1'b0}}, 1'b1} << tap_sel;
  wire [SEL_TAPS-1:0] tap_read = sel_onehot & {SEL_TAPS{read}};

  assign tap_write = {chain_valid_reg, trk_valid_reg, mon_valid_reg, hit_valid_reg} &
      {TAPS{recording}};

  // Taps 0 to 7
  genvar l;
  generate
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin : g_layer
      tak_spy_tap #(
          .ENTRY_W(HIT_ENTRY_W),
          .DEPTH  (DEPTH),
          .ADDR_W (ADDR_W),
          .EVENTS (EVENTS)
      ) u_tap (
          .clk         (clk),
          .rst_n       (rst_n),
          .restart     (release_reg),
          .hold        (frozen_reg),
          .record      (tap_write[l]),
          .record_entry({hit_last_reg[l], hit_tag_reg[l*8+:8], hit_data_reg[l*32+:32]}),
          .record_begin(hit_begin[l]),
          .record_tag  (hit_event_reg[l*8+:8]),
          .read        (tap_read[l]),
          .read_pos    (rd_pos[ADDR_W-1:0]),
          .read_entry  (hit_read_entry[l*HIT_ENTRY_W+:HIT_ENTRY_W]),
          .fail_tag    (fail_tag_reg),
          .next_pos    (tap_next_pos[l*ADDR_W+:ADDR_W]),
          .wrapped     (tap_wrapped[l]),
          .fail_found  (tap_found[l]),
          .fail_pos    (tap_fail_pos[l*ADDR_W+:ADDR_W]),
          .fail_lapped (tap_fail_lapped[l])
      );
    end
  endgenerate

  // Tap 8
  tak_spy_tap #(
      .ENTRY_W(MON_ENTRY_W),
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .EVENTS (EVENTS)
  ) u_mon_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (release_reg),
      .hold        (frozen_reg),
      .record      (tap_write[TAP_MON]),
      .record_entry({mon_last_reg, mon_data_reg}),
      .record_begin(mon_after_last_reg),
      .record_tag  (mon_tag),
      .read        (tap_read[TAP_MON]),
      .read_pos    (rd_pos[ADDR_W-1:0]),
      .read_entry  (mon_read_entry),
      .fail_tag    (fail_tag_reg),
      .next_pos    (tap_next_pos[TAP_MON*ADDR_W+:ADDR_W]),
      .wrapped     (tap_wrapped[TAP_MON]),
      .fail_found  (tap_found[TAP_MON]),
      .fail_pos    (tap_fail_pos[TAP_MON*ADDR_W+:ADDR_W]),
      .fail_lapped (tap_fail_lapped[TAP_MON])
  );

  // Tap 9
  tak_spy_tap #(
      .ENTRY_W(TRK_ENTRY_W),
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .EVENTS (EVENTS)
  ) u_trk_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (release_reg),
      .hold        (frozen_reg),
      .record      (tap_write[TAP_TRK]),
      .record_entry({trk_last_reg, trk_data_reg}),
      .record_begin(trk_after_last_reg),
      .record_tag  (trk_tag),
      .read        (tap_read[TAP_TRK]),
      .read_pos    (rd_pos[ADDR_W-1:0]),
      .read_entry  (trk_read_entry),
      .fail_tag    (fail_tag_reg),
      .next_pos    (tap_next_pos[TAP_TRK*ADDR_W+:ADDR_W]),
      .wrapped     (tap_wrapped[TAP_TRK]),
      .fail_found  (tap_found[TAP_TRK]),
      .fail_pos    (tap_fail_pos[TAP_TRK*ADDR_W+:ADDR_W]),
      .fail_lapped (tap_fail_lapped[TAP_TRK])
  );

  // Tap 10
  tak_spy_tap #(
      .ENTRY_W(CHAIN_ENTRY_W),
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .EVENTS (EVENTS)
  ) u_chain_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (release_reg),
      .hold        (frozen_reg),
      .record      (tap_write[TAP_CHAIN]),
      .record_entry({chain_last_reg, chain_data_reg}),
      .record_begin(chain_after_last_reg),
      .record_tag  (chain_tag),
      .read        (tap_read[TAP_CHAIN]),
      .read_pos    (rd_pos[ADDR_W-1:0]),
      .read_entry  (chain_read_entry),
      .fail_tag    (fail_tag_reg),
      .next_pos    (tap_next_pos[TAP_CHAIN*ADDR_W+:ADDR_W]),
      .wrapped     (tap_wrapped[TAP_CHAIN]),
      .fail_found  (tap_found[TAP_CHAIN]),
      .fail_pos    (tap_fail_pos[TAP_CHAIN*ADDR_W+:ADDR_W]),
      .fail_lapped (tap_fail_lapped[TAP_CHAIN])
  );

  // Tap selects 11 to 15 see an empty buffer
  assign tap_next_pos[SEL_TAPS*ADDR_W-1:TAPS*ADDR_W] = {(SEL_TAPS - TAPS) * ADDR_W{1'b0}};
  assign tap_wrapped[SEL_TAPS-1:TAPS] = {(SEL_TAPS - TAPS) {1'b0}};
  assign tap_found[SEL_TAPS-1:TAPS] = {(SEL_TAPS - TAPS) {1'b0}};
  assign tap_fail_pos[SEL_TAPS*ADDR_W-1:TAPS*ADDR_W] = {(SEL_TAPS - TAPS) * ADDR_W{1'b0}};
  assign tap_fail_lapped[SEL_TAPS-1:TAPS] = {(SEL_TAPS - TAPS) {1'b0}};

  // Selected tap
  wire [ADDR_W-1:0] sel_pos = tap_next_pos[tap_sel*ADDR_W+:ADDR_W];
  wire [ADDR_W-1:0] sel_found_pos = tap_fail_pos[tap_sel*ADDR_W+:ADDR_W];
  wire sel_tap_exists = (tap_sel < TAPS);
  wire sel_found = tap_found[tap_sel];

  // Status. The failing-event fields wait one cycle after the freeze for the per-tap
  // search, and frozen waits with them so the register view never mixes the two. A release
  // clears the view at once, although the taps restart one cycle later.
  wire release_now = spy_release || release_reg;
  wire status_on = frozen_seen_reg && !release_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_seen_reg     <= 1'b0;
      frozen_out_reg      <= 1'b0;
      fail_tag_out_reg    <= {TAG_W{1'b0}};
      sel_wrapped_reg     <= 1'b0;
      sel_next_pos_reg    <= {POS_W{1'b0}};
      sel_overwritten_reg <= 1'b0;
      sel_missing_reg     <= 1'b0;
      sel_fail_pos_reg    <= {POS_W{1'b0}};
    end else begin
      frozen_seen_reg <= frozen_reg && !release_now;
      frozen_out_reg <= status_on;
      fail_tag_out_reg <= status_on ? fail_tag_reg : {TAG_W{1'b0}};
      sel_wrapped_reg <= !release_now && tap_wrapped[tap_sel];
      sel_next_pos_reg <= release_now ? {POS_W{1'b0}} : {{(POS_W - ADDR_W) {1'b0}}, sel_pos};
      sel_overwritten_reg <= status_on && sel_found && tap_fail_lapped[tap_sel];
      sel_missing_reg <= status_on && sel_tap_exists && !sel_found;
      sel_fail_pos_reg    <= (status_on && sel_found) ? {{(POS_W - ADDR_W) {1'b0}}, sel_found_pos} :
          {POS_W{1'b0}};
    end
  end

  // Read, first cycle: the RAM of the selected tap is read, and the address is checked
  // against the depth, the entry layout and the written part of the buffer
  wire pos_in_range = ({{(32 - POS_W) {1'b0}}, rd_pos} < DEPTH_LIMIT);
  wire entry_written = tap_wrapped[tap_sel] || (rd_pos[ADDR_W-1:0] < sel_pos);

  reg  word_exists;
  always @(*) begin
    if (tap_sel < `TAK_LAYERS) begin
      word_exists = (rd_word <= HIT_LAST_WORD);
    end else if (tap_sel == TAP_MON) begin
      word_exists = (rd_word <= MON_LAST_WORD);
    end else if (tap_sel == TAP_TRK) begin
      word_exists = (rd_word <= TRK_LAST_WORD);
    end else if (tap_sel == TAP_CHAIN) begin
      word_exists = (rd_word <= CHAIN_LAST_WORD);
    end else begin
      word_exists = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_frozen_reg  <= 1'b0;
      read_pending_reg <= 1'b0;
      read_ok_reg      <= 1'b0;
    end else begin
      read_frozen_reg  <= frozen_out_reg;
      read_pending_reg <= rd_req;
      read_ok_reg      <= read && pos_in_range && word_exists && entry_written;
    end
  end

  always @(posedge clk) begin
    if (rd_req) begin
      read_tap_reg  <= tap_sel;
      read_word_reg <= rd_word;
    end
  end

  // Read, second cycle: word select
  wire [HIT_ENTRY_W-1:0] hit_entry = hit_read_entry[read_tap_reg[2:0]*HIT_ENTRY_W+:HIT_ENTRY_W];
  wire [31:0] hit_word = read_word_reg[0] ?
      {{(31 - LAST_BIT) {1'b0}}, hit_entry[HIT_ENTRY_W-1], hit_entry[32+:TAG_W]} : hit_entry[31:0];
  wire [31:0] mon_word = read_word_reg[0] ?
      {{(31 - LAST_BIT) {1'b0}}, mon_read_entry[32], {LAST_BIT{1'b0}}} : mon_read_entry[31:0];
  wire [31:0] chain_word = read_word_reg[0] ?
      {{(31 - LAST_BIT) {1'b0}}, chain_read_entry[32], {LAST_BIT{1'b0}}} : chain_read_entry[31:0];
  wire [31:0] trk_word = (read_word_reg == TRK_LAST_WORD) ?
      {{(31 - LAST_BIT) {1'b0}}, trk_read_entry[`TAK_TRACK_W], {LAST_BIT{1'b0}}} :
      trk_read_entry[read_word_reg[2:0]*32+:32];

  reg [31:0] read_word;
  always @(*) begin
    if (read_tap_reg < `TAK_LAYERS) begin
      read_word = hit_word;
    end else if (read_tap_reg == TAP_MON) begin
      read_word = mon_word;
    end else if (read_tap_reg == TAP_CHAIN) begin
      read_word = chain_word;
    end else begin
      read_word = trk_word;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_data_reg  <= 32'd0;
    end else begin
      rd_valid_reg <= read_pending_reg;
      rd_data_reg  <= read_ok_reg ? read_word : 32'd0;
    end
  end

  assign rd_valid        = rd_valid_reg;
  assign rd_data         = rd_data_reg;
  assign frozen          = frozen_out_reg;
  assign fail_tag        = fail_tag_out_reg;
  assign sel_wrapped     = sel_wrapped_reg;
  assign sel_next_pos    = sel_next_pos_reg;
  assign sel_overwritten = sel_overwritten_reg;
  assign sel_missing     = sel_missing_reg;
  assign sel_fail_pos    = sel_fail_pos_reg;

endmodule
