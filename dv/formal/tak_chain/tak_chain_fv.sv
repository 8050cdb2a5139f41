// Road chain merge harness
`include "tak_defs.vh"

// Yosys checks an assertion of a clocked block on the values before the edge, a step late. The
// proof checks in the cycle itself, and simulation at the edge.
`ifndef CHECK_NOW
`ifdef FORMAL
`define CHECK_NOW always @*
`else
`define CHECK_NOW always @(posedge clk)
`endif
`endif

module tak_chain_fv (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            dp_flush_next,
    input wire                            flush_busy_next,
    input wire                            run_next,
    input wire                            run_start,
    input wire                            active_up,
    input wire [`TAK_CHAIN_TIMEOUT_W-1:0] timeout,
    input wire                            level_clear,
    input wire                            datapath_empty,
    input wire                            local_valid,
    input wire [                    31:0] local_data,
    input wire                            local_up,
    input wire [                    31:0] s_chain_tdata,
    input wire                            s_chain_tlast,
    input wire                            s_chain_tvalid,
    input wire                            m_mon_tready,
    // Tracked words
    input wire                            pick_local,
    input wire                            pick_up,
    input wire                            pick_out,
    input wire                            pick_second
);

  // The chain registers run and the flush from their next values, and the harness keeps the
  // same copies
  reg dp_flush_reg;
  reg flushing_reg;
  reg run_reg;

  always @(posedge clk) begin
    dp_flush_reg <= rst_n && dp_flush_next;
    flushing_reg <= rst_n && flush_busy_next;
    run_reg      <= rst_n && run_next;
  end

  wire dp_flush = dp_flush_reg;
  wire flushing = flushing_reg;
  wire run = run_reg;

  localparam LOCAL_DEPTH = 4;
  localparam UP_DEPTH = 4;

  localparam [1:0] ROAD = `TAK_MON_T_ROAD;
  localparam [1:0] BITMAP = `TAK_MON_T_BITMAP;
  localparam [1:0] END = `TAK_MON_T_END;

  localparam [1:0] BOUNDARY = 2'd0;
  localparam [1:0] TAKE = 2'd1;
  localparam [1:0] DROP = 2'd2;

  localparam WAIT_W = `TAK_CHAIN_TIMEOUT_W;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};
  localparam [12:0] ROADS_MAX = 13'h1FFF;
  localparam [3:0] LOCAL_WORDS = 4'(LOCAL_DEPTH);
  localparam [3:0] UP_WORDS = 4'(UP_DEPTH);

  // Upstream end entry flags
  localparam E_MISMATCH = 25;
  localparam E_GOOD = 24;

  function automatic [7:0] tag_of(input [31:0] word);
    tag_of = (word[`TAK_MON_TYPE] == END) ? word[`TAK_ME_TAG] : word[`TAK_MR_TAG];
  endfunction

  function automatic road_follows(input [31:0] word);
    road_follows = (word[`TAK_MON_TYPE] == ROAD) && word[`TAK_MR_BITMAP_FOLLOWS];
  endfunction

  function automatic good_word(input [31:0] word);
    good_word = !(^word) && word[`TAK_MON_TYPE] != 2'd3;
  endfunction

  // Queue entries as tak_chain packs them
  function automatic [31:0] local_entry(input up, input [31:0] word);
    local_entry = {word[31:30], up, word[28:0]};
  endfunction

  function automatic entry_end(input [31:0] entry);
    entry_end = entry[30] && entry[29];
  endfunction

  function automatic entry_cut(input [31:0] entry);
    entry_cut = !entry[30] && entry[29];
  endfunction

  function automatic entry_two(input [31:0] entry);
    entry_two = !entry[30] && entry[`TAK_MR_BITMAP_FOLLOWS];
  endfunction

  function automatic [7:0] entry_tag(input [31:0] entry);
    entry_tag = entry_end(entry) ? entry[`TAK_ME_TAG] : entry[`TAK_MR_TAG];
  endfunction

  function automatic [31:0] entry_word(input [31:0] entry);
    entry_word = {1'b0, entry[30], ^{entry[30], entry[28:0]}, entry[28:0]};
  endfunction

  wire        local_ready;
  wire        s_chain_tready;
  wire [31:0] m_mon_tdata;
  wire        m_mon_tlast;
  wire        m_mon_tvalid;
  wire        m_mon_upstream;
  wire        idle;
  wire        flush_busy;
  wire        lost;
  wire        joined;
  wire        frame_open;
  wire [15:0] local_peak;
  wire [15:0] up_peak;
  wire [ 1:0] drop_count;
  wire        idle_drop;

  tak_chain #(
      .LOCAL_DEPTH(LOCAL_DEPTH),
      .UP_DEPTH   (UP_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_flush_next  (dp_flush_next),
      .flush_busy_next(flush_busy_next),
      .run_next       (run_next),
      .run_start     (run_start),
      .active_setting({1'b0, active_up, 8'd0}),
      .timeout       (timeout),
      .level_clear   (level_clear),
      .datapath_empty(datapath_empty),
      .local_valid   (local_valid),
      .local_ready   (local_ready),
      .local_data    (local_data),
      .local_up      (local_up),
      .s_chain_tdata (s_chain_tdata),
      .s_chain_tlast (s_chain_tlast),
      .s_chain_tvalid(s_chain_tvalid),
      .s_chain_tready(s_chain_tready),
      .m_mon_tdata   (m_mon_tdata),
      .m_mon_tlast   (m_mon_tlast),
      .m_mon_tvalid  (m_mon_tvalid),
      .m_mon_tready  (m_mon_tready),
      .m_mon_upstream(m_mon_upstream),
      .idle          (idle),
      .flush_busy    (flush_busy),
      .lost          (lost),
      .joined        (joined),
      .frame_open    (frame_open),
      .local_peak    (local_peak),
      .up_peak       (up_peak),
      .drop_count    (drop_count),
      .idle_drop     (idle_drop)
  );

  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  // Queue and output-stage interfaces
  wire local_push = local_valid && local_ready;
  wire up_accept = s_chain_tvalid && s_chain_tready;
  wire mon_beat = m_mon_tvalid && m_mon_tready;

  wire local_pop_one = u_dut.local_pop_one;
  wire local_pop_two = u_dut.local_pop_two;
  wire local_popped = local_pop_one || local_pop_two;
  wire [32:0] local_head = u_dut.local_head;
  wire up_push = u_dut.up_push;
  wire up_commit = u_dut.up_commit;
  wire up_discard = u_dut.up_discard;
  wire up_clear = u_dut.up_clear;
  wire up_pop_one = u_dut.up_pop_one;
  wire up_pop_two = u_dut.up_pop_two;
  wire up_popped = up_pop_one || up_pop_two;
  wire [31:0] up_head = u_dut.up_head;
  wire [31:0] up_next = u_dut.up_next;
  wire [31:0] up_push_data = u_dut.up_push_data;
  wire out_push = u_dut.out_push;
  wire out_push_two = u_dut.out_push_two;
  wire [33:0] word_0 = u_dut.out_word_0;
  wire [33:0] word_1 = u_dut.out_word_1;

  // Environment
  reg flushing_prev_reg;
  reg flush_busy_prev_reg;
  reg rst_n_prev_reg;
  always @(posedge clk) begin
    flushing_prev_reg <= flushing;
    flush_busy_prev_reg <= flush_busy;
    rst_n_prev_reg <= rst_n;
  end

  `CHECK_NOW begin
    if (!first_reg) begin
      copy_flush : assert (dp_flush == u_dut.dp_flush_reg);
      copy_busy : assert (flushing == u_dut.flush_busy_reg);
      copy_run : assert (run == u_dut.run_reg);
    end
  end

  // Flush sequence of tak_csr. A pulse comes only while the busy flag is down, and the flag stays
  // up while this unit is busy.
  `CHECK_NOW begin
    if (first_reg) assume (!rst_n);
    if (rst_n && !first_reg) begin
      if (!rst_n_prev_reg) assume (!flushing);
      if (dp_flush) assume (flushing && !flushing_prev_reg);
      if (rst_n_prev_reg && flushing && !flushing_prev_reg) assume (dp_flush);
      if (rst_n_prev_reg && flushing_prev_reg && flush_busy_prev_reg) assume (flushing);
    end
  end

  // Local stream as tak_mon sends it
  reg stream_open_reg;
  reg [7:0] stream_tag_reg;
  reg stream_up_reg;
  reg stream_bitmap_reg;
  wire [1:0] local_kind = local_data[`TAK_MON_TYPE];
  wire [7:0] local_tag = tag_of(local_data);
  wire local_is_end = (local_kind == END);
  wire local_take = rst_n && !dp_flush && local_push;

  `CHECK_NOW begin
    if (local_take) begin
      assume (good_word(local_data));
      assume (local_tag < 8'd4);
      assume ((local_kind == BITMAP) == stream_bitmap_reg);
      if (stream_open_reg) assume (local_tag == stream_tag_reg && local_up == stream_up_reg);
      if (local_is_end) assume (local_data[28:23] == 6'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      stream_open_reg   <= 1'b0;
      stream_bitmap_reg <= 1'b0;
    end else if (local_push) begin
      stream_open_reg   <= !local_is_end;
      stream_tag_reg    <= local_tag;
      stream_up_reg     <= local_up;
      stream_bitmap_reg <= road_follows(local_data);
    end
  end

  // Upstream tags 0 to 3
  wire [1:0] up_kind = s_chain_tdata[`TAK_MON_TYPE];
  `CHECK_NOW begin
    if (rst_n && up_accept) begin
      if (up_kind == ROAD || up_kind == BITMAP) assume (s_chain_tdata[20:15] == 6'd0);
      if (up_kind == END) assume (s_chain_tdata[7:2] == 6'd0);
    end
  end

  // Queue occupancy
  reg [3:0] local_held_reg;
  reg [3:0] up_held_reg;
  reg up_pending_reg;
  reg accept_pending_reg;
  wire [3:0] local_pops = local_pop_two ? 4'd2 : {3'd0, local_pop_one};
  wire [3:0] up_pops = up_pop_two ? 4'd2 : {3'd0, up_pop_one};
  wire [3:0] up_discarded = (up_discard && up_pending_reg) ? 4'd1 : 4'd0;
  wire up_pair_commit = up_push && up_commit && !s_chain_tlast && s_chain_tdata[31:30] == BITMAP;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) local_held_reg <= 4'd0;
    else local_held_reg <= local_held_reg + {3'd0, local_push} - local_pops;
    if (!rst_n || up_clear) begin
      up_held_reg <= 4'd0;
      up_pending_reg <= 1'b0;
    end else begin
      up_held_reg <= up_held_reg + {3'd0, up_push} - up_discarded - up_pops;
      up_pending_reg <= !up_commit && ((up_pending_reg && !up_discard) || up_push);
    end
    if (!rst_n) accept_pending_reg <= 1'b0;
    else if (up_accept) accept_pending_reg <= up_push && !up_commit;
    else if (up_clear) accept_pending_reg <= 1'b0;
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      queue_local_bound : assert (local_held_reg <= LOCAL_WORDS && 4'(u_dut.local_count) == local_held_reg);
      queue_up_bound : assert (up_held_reg <= UP_WORDS && 4'(u_dut.up_count) == up_held_reg);
      queue_local_ready : assert (local_ready == (local_held_reg < LOCAL_WORDS));
      queue_up_ready : assert (s_chain_tready == (!flushing && up_held_reg < UP_WORDS));
      queue_local_pop : assert (!local_popped || (u_dut.local_head_valid && local_pops <= local_held_reg));
      queue_local_pop_two : assert (!local_pop_two || u_dut.local_next_valid);
      queue_up_pop : assert (!up_popped || (u_dut.up_head_valid && up_pops <= up_held_reg - up_pending_reg));
      queue_up_pop_two : assert (!up_pop_two || u_dut.up_next_valid);
      queue_up_write : assert (!up_push || (up_accept && entry_end(up_push_data) == s_chain_tlast &&
                                            (s_chain_tlast ? up_push_data[23:0] == s_chain_tdata[23:0] :
                                             entry_word(up_push_data) == s_chain_tdata)));
      queue_up_pair : assert (!up_pair_commit || accept_pending_reg);
    end
  end

  // Event numbers modulo 8. The event at the merge is the oldest one whose merged end-event word
  // has not been sent.
  reg [2:0] local_ends_reg;
  reg [2:0] merged_ends_reg;
  reg [7:0] event_tag_reg[0:7];
  reg event_up_reg[0:7];
  reg close_pending_reg;
  wire out_local = out_push && !word_0[33] && !word_0[32];
  wire out_up = out_push && word_0[33];
  wire out_end = out_push && word_0[32] && !close_pending_reg;
  wire out_close = out_push && word_0[32] && close_pending_reg;
  wire event_start = local_take && !stream_open_reg;
  wire current_valid = (local_ends_reg != merged_ends_reg) || stream_open_reg;
  wire [7:0] current_tag = event_tag_reg[merged_ends_reg];
  wire current_up = event_up_reg[merged_ends_reg];

  always @(posedge clk) begin
    if (event_start) begin
      event_tag_reg[local_ends_reg] <= local_tag;
      event_up_reg[local_ends_reg]  <= local_up;
    end
    if (!rst_n || dp_flush) begin
      local_ends_reg  <= 3'd0;
      merged_ends_reg <= 3'd0;
    end else begin
      if (local_push && local_is_end) local_ends_reg <= local_ends_reg + 3'd1;
      if (out_end) merged_ends_reg <= merged_ends_reg + 3'd1;
    end
  end

  // Tracked local word. An end-event word is taken by the merge, and the merged word of its event
  // is checked when it is sent.
  reg local_track_reg;
  reg local_track_taken_reg;
  reg [31:0] local_track_data;
  reg local_track_up_reg;
  reg [2:0] local_track_ahead_reg;
  reg [2:0] local_track_event_reg;
  wire local_track_end = (local_track_data[`TAK_MON_TYPE] == END);
  wire local_track_queued = local_track_reg && !local_track_taken_reg;
  wire local_track_first = local_track_queued && local_popped && local_track_ahead_reg == 3'd0;
  wire local_track_second = local_track_queued && local_pop_two && local_track_ahead_reg == 3'd1;
  wire local_track_pick = pick_local && local_take && !local_track_reg;

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      local_track_reg <= 1'b0;
    end else if (local_track_pick) begin
      local_track_reg <= 1'b1;
      local_track_taken_reg <= 1'b0;
      local_track_data <= local_data;
      local_track_up_reg <= local_up;
      local_track_ahead_reg <= local_held_reg[2:0] - local_pops[2:0];
      local_track_event_reg <= local_ends_reg;
    end else if (local_track_first && local_track_end) begin
      local_track_taken_reg <= 1'b1;
    end else if (local_track_first || local_track_second) begin
      local_track_reg <= 1'b0;
    end else if (local_track_queued) begin
      local_track_ahead_reg <= local_track_ahead_reg - local_pops[2:0];
    end else if (out_end && merged_ends_reg == local_track_event_reg) begin
      local_track_reg <= 1'b0;
    end
  end

  `CHECK_NOW begin
    if (rst_n && !dp_flush && !first_reg) begin
      if (local_track_first && !local_track_end) begin
        local_word_first : assert (out_local && word_0[31:0] == local_track_data);
        local_word_event_first : assert (merged_ends_reg == local_track_event_reg);
      end
      if (local_track_second) begin
        local_word_second : assert (out_local && out_push_two && word_1[31:0] == local_track_data && !word_1[33]);
        local_word_event_second : assert (merged_ends_reg == local_track_event_reg);
      end
      if (local_track_first && local_track_end) local_end_alone : assert (local_pop_one && !out_local);
      if (out_end && local_track_reg && local_track_taken_reg && merged_ends_reg == local_track_event_reg)
      begin
        local_end_tag : assert (word_0[`TAK_ME_TAG] == local_track_data[`TAK_ME_TAG]);
        local_end_flags : assert ((word_0[22:21] & local_track_data[22:21]) == local_track_data[22:21]);
        if (!local_track_up_reg) local_end_clear : assert (word_0[28:23] == 6'd0);
      end
    end
  end

  // Tracked upstream entry
  reg up_track_reg;
  reg up_track_pending_reg;
  reg [31:0] up_track_entry_reg;
  reg [31:0] up_track_data_reg;
  reg [2:0] up_track_ahead_reg;
  wire up_track_pick = pick_up && up_push && !up_track_reg;
  wire up_track_first = up_track_reg && up_popped && up_track_ahead_reg == 3'd0;
  wire up_track_second = up_track_reg && up_pop_two && up_track_ahead_reg == 3'd1;
  wire [2:0] up_ahead_now = up_held_reg[2:0] - up_discarded[2:0] - up_pops[2:0];

  always @(posedge clk) begin
    if (!rst_n || up_clear) begin
      up_track_reg <= 1'b0;
    end else if (up_track_pick) begin
      up_track_reg <= 1'b1;
      up_track_pending_reg <= !up_commit;
      up_track_entry_reg <= up_push_data;
      up_track_data_reg <= s_chain_tdata;
      up_track_ahead_reg <= up_ahead_now;
    end else if (up_track_first || up_track_second || (up_track_pending_reg && up_discard)) begin
      up_track_reg <= 1'b0;
    end else if (up_track_reg) begin
      up_track_ahead_reg <= up_track_ahead_reg - up_pops[2:0];
      if (up_commit) up_track_pending_reg <= 1'b0;
    end
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      if (up_track_first && out_up) up_word_first : assert (word_0[31:0] == up_track_data_reg);
      if (up_track_second && out_up) up_word_second : assert (word_1[31:0] == up_track_data_reg);
    end
  end

`ifdef FORMAL
  // The unit moves the payload bits without looking at them but for the parity, so the proof
  // keeps them zero in every word but the tracked ones. The parity bit stays free, and an
  // upstream end word counts up to 15 roads or 0x1FFF.
  wire [31:0] local_payload = (local_kind == ROAD) ? 32'h1DE0_1FFF :
      (local_kind == BITMAP) ? 32'h1FE0_1FFF : 32'h001F_FF00;
  wire [31:0] up_payload = (up_kind == ROAD) ? 32'h1DE0_1FFF : (up_kind == BITMAP) ? 32'h1FE0_1FFF :
      (up_kind == END) ? 32'h1F00_0000 : 32'h1FFF_FFFF;
  `CHECK_NOW begin
    if (local_take && !local_track_pick) assume ((local_data & local_payload) == 32'd0);
    if (rst_n && up_accept && !(pick_up && !up_track_reg)) assume ((s_chain_tdata & up_payload) == 32'd0);
    if (rst_n && up_accept && up_kind == END)
      assume (s_chain_tdata[20:12] == 9'd0 || s_chain_tdata[`TAK_ME_ROADS] == ROADS_MAX);
  end
`endif

  // Upstream read side of the merge. It follows what the merge does with the head item, and the
  // checks below hold every step to the rules.
  reg [1:0] read_state_reg;
  reg [7:0] drop_tag_reg;
  reg lost_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg started_reg;
  reg local_done_reg;
  reg local_flushed_reg;
  reg local_error_reg;
  reg up_ended_reg;
  reg fired_reg;
  reg lost_close_reg;
  reg end_fields_reg;
  reg [31:0] up_end_reg;
  reg [12:0] up_roads_reg;

  wire head_end = entry_end(up_head);
  wire head_two = entry_two(up_head);
  wire head_whole = u_dut.up_head_valid && (!head_two || u_dut.up_next_valid);
  wire head_good_end = head_end && up_head[E_GOOD];
  wire [7:0] head_tag = entry_tag(up_head);
  wire [7:0] distance = head_tag - current_tag;
  wire head_equal = (distance == 8'd0);
  wire head_behind = distance[7];
  wire head_ahead = !head_equal && !head_behind;
  wire head_has_tag = !head_end || head_good_end;

  wire in_boundary = (read_state_reg == BOUNDARY);
  wire in_take = (read_state_reg == TAKE);
  wire in_drop = (read_state_reg == DROP);

  wire merge_live = rst_n && !dp_flush && !close_pending_reg;
  wire at_merge = current_valid && (u_dut.local_head_valid || started_reg);
  wire up_turn = merge_live && at_merge && current_up && !up_ended_reg;
  wire packet_dropped = up_popped && !head_end && !out_up;
  wire end_popped = up_popped && head_end;
  wire end_taken = end_popped && (in_take || (in_boundary && head_good_end && head_equal));
  wire end_tagless = end_popped && in_boundary && !head_good_end;
  wire end_fields = end_taken && head_good_end && head_equal;
  wire cut_take = up_turn && in_take && head_whole && !head_end && !head_equal;
  wire cut_drop = up_turn && in_drop && head_whole && !head_end && head_tag != drop_tag_reg;
  wire missing = up_turn && in_boundary && head_whole && head_has_tag && head_ahead;
  wire waiting = up_turn && local_done_reg && u_dut.up_visible_empty;
  wire counting = waiting && !lost_reg && !up_accept;
  wire fire = counting && (timeout != {WAIT_W{1'b0}}) &&
      ({1'b0, wait_reg} + 1'b1 >= {1'b0, timeout});
  wire lost_close = waiting && lost_reg;
  wire up_ends = end_taken || end_tagless || cut_take || missing || fire || lost_close;
  wire local_end_popped = local_pop_one && local_head[`TAK_MON_TYPE] == END;

  always @(posedge clk) begin
    if (!rst_n || dp_flush || u_dut.up_idle) begin
      read_state_reg <= BOUNDARY;
    end else if (out_up) begin
      read_state_reg <= TAKE;
    end else if (packet_dropped) begin
      read_state_reg <= DROP;
      drop_tag_reg   <= head_tag;
    end else if (end_popped || cut_take || cut_drop) begin
      read_state_reg <= BOUNDARY;
    end else if (fire && in_take) begin
      read_state_reg <= DROP;
      drop_tag_reg   <= current_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      lost_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
    end else begin
      if (fire) lost_reg <= 1'b1;
      else if (out_up || end_taken || missing) lost_reg <= 1'b0;
      if (up_accept || fire) wait_reg <= {WAIT_W{1'b0}};
      else if (counting && wait_reg != WAIT_MAX - 1'b1) wait_reg <= wait_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush || out_end) begin
      started_reg <= 1'b0;
      local_done_reg <= 1'b0;
      local_flushed_reg <= 1'b0;
      local_error_reg <= 1'b0;
      up_ended_reg <= 1'b0;
      fired_reg <= 1'b0;
      lost_close_reg <= 1'b0;
      end_fields_reg <= 1'b0;
      up_roads_reg <= 13'd0;
    end else begin
      if (local_popped) started_reg <= 1'b1;
      if (local_end_popped) begin
        local_done_reg <= 1'b1;
        local_flushed_reg <= local_head[`TAK_ME_FLUSHED];
        local_error_reg <= local_head[`TAK_ME_ERROR];
      end
      if (up_ends) up_ended_reg <= 1'b1;
      if (fire) fired_reg <= 1'b1;
      if (lost_close || (missing && lost_reg)) lost_close_reg <= 1'b1;
      if (end_fields) begin
        end_fields_reg <= 1'b1;
        up_end_reg <= up_head;
      end
      if (out_up && up_roads_reg != ROADS_MAX) up_roads_reg <= up_roads_reg + 13'd1;
    end
  end

  // Merged end-event word
  wire [4:0] faults = word_0[`TAK_ME_FAULTS];
  wire [12:0] up_end_count = up_end_reg[`TAK_ME_ROADS];
  wire count_fault = end_fields_reg && up_end_count != ROADS_MAX && up_end_count != up_roads_reg;
  wire both_ended = current_valid && local_done_reg && (up_ended_reg || !current_up);

  `CHECK_NOW begin
    if (rst_n && !dp_flush && !first_reg) begin
      merge_local_pop : assert (!local_popped || (current_valid && !local_done_reg && !close_pending_reg));
      merge_up_pop : assert (!up_popped || (up_turn && head_whole && up_pop_two == head_two));
      merge_up_forward : assert (!out_up || (up_popped && !head_end && head_equal && !in_drop &&
                                             word_0[31:0] == entry_word(up_head) &&
                                             out_push_two == head_two &&
                                             (!out_push_two || word_1[31:0] == entry_word(up_next))));
      merge_up_drop : assert (!packet_dropped || (in_boundary && head_behind) ||
                              (in_drop && head_tag == drop_tag_reg));
      merge_up_end : assert (!end_popped || !(in_boundary && head_good_end && head_ahead));
      merge_idle : assert (!u_dut.up_idle || (current_valid && !current_up) ||
                           (!current_valid && !local_valid && datapath_empty &&
                            (!run || !active_up)));
      if (out_end) begin
        merge_end_both : assert (both_ended);
        merge_end_tag : assert (word_0[`TAK_ME_TAG] == current_tag && word_0[31:30] == END);
        merge_end_flushed : assert (word_0[`TAK_ME_FLUSHED] ==
                                    (local_flushed_reg || (end_fields_reg && up_end_reg[`TAK_ME_FLUSHED])));
        merge_end_error : assert (word_0[`TAK_ME_ERROR] ==
                                  (local_error_reg || (end_fields_reg && up_end_reg[`TAK_ME_ERROR])));
        merge_end_chain_error : assert (word_0[`TAK_ME_CHAIN_ERROR] ==
                                        ((end_fields_reg && up_end_reg[`TAK_ME_CHAIN_ERROR]) || faults != 5'd0));
        merge_end_timeout : assert (faults[`TAK_CF_TIMEOUT] == fired_reg);
        merge_end_lost : assert (faults[`TAK_CF_LOST] == lost_close_reg);
        merge_end_count : assert (faults[`TAK_CF_COUNT] == count_fault);
        if (!current_up) merge_end_alone : assert (word_0[28:23] == 6'd0 && up_roads_reg == 13'd0);
      end
      merge_end_due : assert (!(both_ended && merge_live && u_dut.out_room) || out_end);
    end
  end

  // Flush close
  reg frame_pushed_reg;
  reg [7:0] frame_push_tag_reg;
  reg [12:0] frame_push_roads_reg;
  wire word_0_road = (word_0[31:30] == ROAD);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_pushed_reg <= 1'b0;
      frame_push_roads_reg <= 13'd0;
      close_pending_reg <= 1'b0;
    end else begin
      if (dp_flush) close_pending_reg <= frame_pushed_reg;
      else if (out_close) close_pending_reg <= 1'b0;
      if (out_push && word_0[32]) begin
        frame_pushed_reg <= 1'b0;
        frame_push_roads_reg <= 13'd0;
      end else if (out_push) begin
        frame_pushed_reg <= 1'b1;
        frame_push_tag_reg <= tag_of(word_0[31:0]);
        if (word_0_road && frame_push_roads_reg != ROADS_MAX)
          frame_push_roads_reg <= frame_push_roads_reg + 13'd1;
      end
    end
  end

  reg [31:0] close_word;
  always @* begin
    close_word = 32'd0;
    close_word[`TAK_MON_TYPE] = END;
    close_word[`TAK_ME_TAG] = frame_push_tag_reg;
    close_word[`TAK_ME_ROADS] = frame_push_roads_reg;
    close_word[`TAK_ME_FLUSHED] = 1'b1;
    close_word[`TAK_MON_PARITY] = ^close_word;
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      close_first : assert (!close_pending_reg || !out_push || word_0[32]);
      if (out_close) close_fields : assert (word_0 == {2'b01, close_word} && !out_push_two);
      close_none_in_flush : assert (!(dp_flush && out_push));
    end
  end

  // Output stage order
  reg [2:0] out_held_reg;
  reg out_track_reg;
  reg [33:0] out_track_word_reg;
  reg [2:0] out_ahead_reg;
  wire [2:0] out_pushes = out_push ? (out_push_two ? 3'd2 : 3'd1) : 3'd0;
  wire out_pick = pick_out && out_push && !out_track_reg;
  wire out_pick_second = pick_second && out_push_two;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_held_reg  <= 3'd0;
      out_track_reg <= 1'b0;
    end else begin
      out_held_reg <= out_held_reg + out_pushes - {2'd0, mon_beat};
      if (out_pick) begin
        out_track_reg <= 1'b1;
        out_track_word_reg <= out_pick_second ? word_1 : word_0;
        out_ahead_reg <= out_held_reg - {2'd0, mon_beat} + {2'd0, out_pick_second};
      end else if (out_track_reg && mon_beat) begin
        if (out_ahead_reg == 3'd0) out_track_reg <= 1'b0;
        else out_ahead_reg <= out_ahead_reg - 3'd1;
      end
    end
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      out_bound : assert (out_held_reg <= 3'd5 && (!m_mon_tvalid || out_held_reg != 3'd0));
      if (out_track_reg && mon_beat && out_ahead_reg == 3'd0)
        out_order : assert ({m_mon_upstream, m_mon_tlast, m_mon_tdata} == out_track_word_reg);
    end
  end

  // m_mon port
  reg mon_wait_reg;
  reg [33:0] mon_word_reg;
  reg mon_frame_reg;
  reg [7:0] mon_frame_tag_reg;
  reg [12:0] mon_roads_reg;
  reg mon_pair_reg;
  reg mon_pair_up_reg;
  reg [7:0] mon_pair_tag_reg;
  wire [1:0] mon_kind = m_mon_tdata[`TAK_MON_TYPE];
  wire [7:0] mon_tag = tag_of(m_mon_tdata);

  always @(posedge clk) begin
    mon_wait_reg <= rst_n && m_mon_tvalid && !m_mon_tready;
    mon_word_reg <= {m_mon_upstream, m_mon_tlast, m_mon_tdata};
    if (!rst_n) begin
      mon_frame_reg <= 1'b0;
      mon_roads_reg <= 13'd0;
      mon_pair_reg  <= 1'b0;
    end else if (mon_beat) begin
      mon_pair_reg <= road_follows(m_mon_tdata);
      mon_pair_up_reg <= m_mon_upstream;
      mon_pair_tag_reg <= mon_tag;
      mon_frame_reg <= !m_mon_tlast;
      mon_frame_tag_reg <= mon_tag;
      if (m_mon_tlast) mon_roads_reg <= 13'd0;
      else if (mon_kind == ROAD && mon_roads_reg != ROADS_MAX) mon_roads_reg <= mon_roads_reg + 13'd1;
    end
  end

  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      if (mon_wait_reg)
        mon_hold : assert (m_mon_tvalid && {m_mon_upstream, m_mon_tlast, m_mon_tdata} == mon_word_reg);
      mon_pair_next : assert (!mon_pair_reg || m_mon_tvalid);
      if (m_mon_tvalid) begin
        mon_parity : assert (good_word(m_mon_tdata));
        mon_last : assert (m_mon_tlast == (mon_kind == END) && !(m_mon_tlast && m_mon_upstream));
        mon_pair : assert (mon_pair_reg ? (mon_kind == BITMAP && m_mon_upstream == mon_pair_up_reg &&
                                           mon_tag == mon_pair_tag_reg) : mon_kind != BITMAP);
        mon_frame_tag : assert (!mon_frame_reg || mon_tag == mon_frame_tag_reg);
        mon_count : assert (!m_mon_tlast || m_mon_tdata[`TAK_ME_ROADS] == mon_roads_reg);
      end
    end
  end

`ifdef LEMMAS
  // Lemmas for k-induction, on the queues and the output stage read head first
  localparam LOCAL_AW = $clog2(LOCAL_DEPTH);
  localparam UP_AW = $clog2(UP_DEPTH);

  wire [2:0] local_prefetched = u_dut.u_local_queue.prefetch_count_reg;
  wire local_inflight = u_dut.u_local_queue.inflight_reg;
  wire [1:0] local_prefetch_rd = u_dut.u_local_queue.prefetch_rd_reg;
  wire [LOCAL_AW-1:0] local_rd_ptr = u_dut.u_local_queue.rd_ptr_reg;
  wire [3:0] local_in_ram = 4'(u_dut.u_local_queue.ram_count_reg);
  wire [LOCAL_AW-1:0] local_wr_ptr = u_dut.u_local_queue.wr_ptr_reg;
  wire [63:0] local_read = u_dut.u_local_queue.u_ram.g_flops.u_model.rd_data_reg;
  wire [63:0] local_wr_line = u_dut.u_local_queue.u_ram.g_flops.u_model.mem_reg[local_wr_ptr[LOCAL_AW-1:1]];
  reg [31:0] local_view[0:LOCAL_DEPTH-1];
  reg [2:0] local_event[0:LOCAL_DEPTH];
  reg [2:0] local_ends_queued;

  always @* begin
    logic [LOCAL_AW-1:0] address;
    logic [63:0] line;
    for (int k = 0; k < LOCAL_DEPTH; k++) begin
      address = local_rd_ptr + LOCAL_AW'(k) - LOCAL_AW'(local_prefetched) - LOCAL_AW'(local_inflight);
      line = u_dut.u_local_queue.u_ram.g_flops.u_model.mem_reg[address[LOCAL_AW-1:1]];
      if (3'(k) < local_prefetched)
        local_view[k] = u_dut.u_local_queue.prefetch_reg[local_prefetch_rd+2'(k)];
      else if (3'(k) == local_prefetched && local_inflight)
        local_view[k] = u_dut.u_local_queue.rd_odd_reg ? local_read[63:32] : local_read[31:0];
      else local_view[k] = address[0] ? line[63:32] : line[31:0];
    end
    local_event[0] = merged_ends_reg + {2'd0, local_done_reg};
    for (int k = 0; k < LOCAL_DEPTH; k++)
      local_event[k+1] = local_event[k] + {2'd0, 4'(k) < local_held_reg && local_view[k][31:30] == END};
    local_ends_queued = local_event[LOCAL_DEPTH] - local_event[0];
  end

  wire [2:0] up_prefetched = u_dut.u_up_queue.prefetch_count_reg;
  wire up_inflight = u_dut.u_up_queue.inflight_reg;
  wire [1:0] up_prefetch_rd = u_dut.u_up_queue.prefetch_rd_reg;
  wire [UP_AW-1:0] up_rd_ptr = u_dut.u_up_queue.rd_ptr_reg;
  wire [3:0] up_in_ram = 4'(u_dut.u_up_queue.ram_count_reg);
  wire [UP_AW-1:0] up_wr_ptr = u_dut.u_up_queue.wr_ptr_reg;
  wire [UP_AW-1:0] up_visible_ptr = u_dut.u_up_queue.visible_ptr_reg;
  wire [63:0] up_read = u_dut.u_up_queue.u_ram.g_flops.u_model.rd_data_reg;
  wire [63:0] up_wr_line = u_dut.u_up_queue.u_ram.g_flops.u_model.mem_reg[up_wr_ptr[UP_AW-1:1]];
  wire [63:0] up_visible_line = u_dut.u_up_queue.u_ram.g_flops.u_model.mem_reg[up_visible_ptr[UP_AW-1:1]];
  reg [31:0] up_view[0:UP_DEPTH-1];
  reg up_second[0:UP_DEPTH-1];

  always @* begin
    logic [UP_AW-1:0] address;
    logic [63:0] line;
    for (int k = 0; k < UP_DEPTH; k++) begin
      address = up_rd_ptr + UP_AW'(k) - UP_AW'(up_prefetched) - UP_AW'(up_inflight);
      line = u_dut.u_up_queue.u_ram.g_flops.u_model.mem_reg[address[UP_AW-1:1]];
      if (3'(k) < up_prefetched)
        up_view[k] = u_dut.u_up_queue.prefetch_reg[up_prefetch_rd+2'(k)];
      else if (3'(k) == up_prefetched && up_inflight)
        up_view[k] = u_dut.u_up_queue.rd_odd_reg ? up_read[63:32] : up_read[31:0];
      else up_view[k] = address[0] ? line[63:32] : line[31:0];
      up_second[k] = (k > 0) && entry_two(up_view[k-1]);
    end
  end

  // Output stage, the port register first
  wire out_port = u_dut.u_out.tvalid_reg;
  wire [2:0] out_buffered = u_dut.u_out.count_reg;
  wire [1:0] out_rd = u_dut.u_out.rd_reg;
  reg [33:0] out_view[0:4];
  reg out_more[0:5];
  reg [7:0] out_tag[0:5];
  reg [12:0] out_roads[0:5];

  always @* begin
    for (int k = 0; k < 5; k++) begin
      if (k == 0 && out_port)
        out_view[k] = {u_dut.u_out.upstream_reg, u_dut.u_out.tlast_reg, u_dut.u_out.tdata_reg};
      else out_view[k] = u_dut.u_out.buffer_reg[out_rd+2'(k)-2'(out_port)];
    end
    // Frame state ahead of each place
    out_more[0] = mon_frame_reg;
    out_tag[0] = mon_frame_tag_reg;
    out_roads[0] = mon_roads_reg;
    for (int k = 0; k < 5; k++) begin
      if (k < out_held_reg) begin
        out_more[k+1] = !out_view[k][32];
        out_tag[k+1] = tag_of(out_view[k][31:0]);
        out_roads[k+1] = out_view[k][32] ? 13'd0 :
            (out_view[k][31:30] == ROAD && out_roads[k] != ROADS_MAX) ? out_roads[k] + 13'd1 : out_roads[k];
      end else begin
        out_more[k+1] = out_more[k];
        out_tag[k+1] = out_tag[k];
        out_roads[k+1] = out_roads[k];
      end
    end
  end

  reg [31:0] entry;
  reg [31:0] previous;
  `CHECK_NOW begin
    if (rst_n && !first_reg) begin
      // Local queue
      lemma_local_line : assert ((!local_inflight || u_dut.u_local_queue.rd_odd_reg != local_rd_ptr[0]) &&
                                 (!local_wr_ptr[0] || u_dut.u_local_queue.even_word_reg == local_wr_line[31:0]));
      lemma_local_count : assert (u_dut.u_local_queue.pending_reg == 0 &&
                                  local_prefetched + local_inflight + local_in_ram == local_held_reg &&
                                  local_prefetched + local_inflight <= 4 &&
                                  u_dut.u_local_queue.wr_ptr_reg == local_rd_ptr + LOCAL_AW'(local_in_ram) &&
                                  u_dut.u_local_queue.visible_ptr_reg == u_dut.u_local_queue.wr_ptr_reg);
      for (int k = 0; k < LOCAL_DEPTH; k++) begin
        if (4'(k) < local_held_reg) begin
          assert (local_view[k][31:30] != 2'd3 && (local_view[k][31:30] != END || local_view[k][28:23] == 6'd0));
          assert (tag_of(local_view[k]) == event_tag_reg[local_event[k]] &&
                  local_view[k][29] == event_up_reg[local_event[k]]);
          if (road_follows(local_view[k][31:0])) begin
            if (4'(k + 1) < local_held_reg)
              assert (local_view[k+1][31:30] == BITMAP);
            else assert (stream_bitmap_reg);
          end
          if (local_view[k][31:30] == BITMAP)
            assert (k > 0 && road_follows(local_view[k-1][31:0]));
        end
      end
      if (local_held_reg != 0)
        lemma_local_last : assert ((local_view[local_held_reg-1][31:30] == END) == !stream_open_reg);
      lemma_stream_bitmap : assert (!stream_bitmap_reg || (local_held_reg != 0 &&
                                    road_follows(local_view[local_held_reg-1][31:0])));
      lemma_stream_event : assert (!stream_open_reg || (event_tag_reg[local_ends_reg] == stream_tag_reg &&
                                   event_up_reg[local_ends_reg] == stream_up_reg));
      lemma_stream_started : assert (!stream_open_reg || local_held_reg != 0 || (started_reg && !local_done_reg));
      lemma_local_ends : assert (local_ends_reg - merged_ends_reg == local_ends_queued + {2'd0, local_done_reg});

      // Event at the merge
      lemma_event_open : assert (!started_reg || u_dut.u_merge.event_open_reg);
      lemma_event_valid : assert (!current_valid || local_held_reg != 0 || u_dut.u_merge.event_open_reg);
      lemma_event_head : assert (!u_dut.u_merge.event_open_reg || started_reg || u_dut.local_head_valid);
      if (u_dut.u_merge.event_open_reg)
        lemma_event_tag : assert (current_valid && u_dut.u_merge.event_tag_reg == current_tag &&
                                  u_dut.u_merge.event_up_reg == current_up);
      lemma_event_local : assert (u_dut.u_merge.local_done_reg == local_done_reg &&
                                  (!local_done_reg || started_reg) &&
                                  u_dut.u_merge.local_flushed_reg == local_flushed_reg &&
                                  u_dut.u_merge.local_error_reg == local_error_reg);
      lemma_event_up : assert (u_dut.u_merge.up_done_reg == up_ended_reg &&
                               u_dut.u_merge.up_flushed_reg == (end_fields_reg && up_end_reg[`TAK_ME_FLUSHED]) &&
                               u_dut.u_merge.up_error_reg == (end_fields_reg && up_end_reg[`TAK_ME_ERROR]) &&
                               u_dut.u_merge.up_chain_error_reg == (end_fields_reg && up_end_reg[`TAK_ME_CHAIN_ERROR]) &&
                               u_dut.u_merge.up_roads_reg == up_roads_reg);
      lemma_event_faults : assert (u_dut.u_merge.faults_reg[`TAK_CF_TIMEOUT] == fired_reg &&
                                   u_dut.u_merge.faults_reg[`TAK_CF_LOST] == lost_close_reg &&
                                   u_dut.u_merge.faults_reg[`TAK_CF_COUNT] == count_fault);
      lemma_event_closed : assert (u_dut.u_merge.event_open_reg || (!up_ended_reg && !fired_reg &&
                                   !lost_close_reg && !end_fields_reg && up_roads_reg == 13'd0 &&
                                   u_dut.u_merge.faults_reg == 5'd0 &&
                                   (!frame_pushed_reg || close_pending_reg)));
      lemma_event_fields : assert (!end_fields_reg || (up_ended_reg && current_up));
      lemma_event_roads : assert (u_dut.u_merge.roads_reg == (close_pending_reg ? 13'd0 : frame_push_roads_reg) &&
                                  u_dut.u_merge.frame_sent_reg == (frame_pushed_reg && !close_pending_reg));
      lemma_event_sent : assert (!frame_pushed_reg || close_pending_reg ||
                                 (u_dut.u_merge.event_open_reg && frame_push_tag_reg == current_tag));
      lemma_event_up_sent : assert (current_up || (up_roads_reg == 13'd0 && u_dut.u_merge.faults_reg == 5'd0));

      // Read side, timeout and flush
      lemma_read : assert (u_dut.u_merge.frame_state_reg == read_state_reg && read_state_reg != 2'd3 &&
                           u_dut.u_merge.lost_reg == lost_reg &&
                           u_dut.u_merge.wait_reg == wait_reg + 1'b1 && wait_reg != WAIT_MAX);
      lemma_read_take : assert (!in_take || (u_dut.u_merge.event_open_reg && current_up && !up_ended_reg &&
                                             !lost_reg && up_roads_reg != 13'd0));
      lemma_close : assert (u_dut.u_merge.close_reg == close_pending_reg &&
                            (!close_pending_reg || (frame_pushed_reg && u_dut.u_merge.flush_busy_reg &&
                             u_dut.u_merge.close_tag_reg == frame_push_tag_reg &&
                             u_dut.u_merge.close_roads_reg == frame_push_roads_reg)));
      lemma_flush : assert (!u_dut.u_merge.flush_busy_reg ||
                            (rst_n_prev_reg && flushing_prev_reg && flush_busy_prev_reg));

      // Upstream queue and its write side
      lemma_up_line : assert ((!up_inflight || u_dut.u_up_queue.rd_odd_reg != up_rd_ptr[0]) &&
                              (!up_wr_ptr[0] || u_dut.u_up_queue.even_word_reg == up_wr_line[31:0]) &&
                              (!up_visible_ptr[0] || u_dut.u_up_queue.even_word_reg == up_visible_line[31:0]));
      lemma_up_count : assert (4'(u_dut.u_up_queue.pending_reg) == {3'd0, up_pending_reg} &&
                               u_dut.u_up.hold_reg == up_pending_reg &&
                               !(u_dut.u_up.tail_reg && up_pending_reg) &&
                               accept_pending_reg == up_pending_reg &&
                               up_prefetched + up_inflight + up_in_ram + up_pending_reg == up_held_reg &&
                               up_prefetched + up_inflight <= 4 &&
                               up_visible_ptr == up_rd_ptr + UP_AW'(up_in_ram) &&
                               up_wr_ptr == up_visible_ptr + UP_AW'(up_pending_reg));
      for (int k = 0; k < UP_DEPTH; k++) begin
        if (4'(k) < up_held_reg) begin
          entry = up_view[k];
          previous = (k > 0) ? up_view[k-1] : 32'd0;
          if (entry_end(entry)) begin
            assert (!up_second[k]);
            if (k > 0)
              assert (entry[E_MISMATCH] == (entry[E_GOOD] && !entry_end(previous) &&
                                            entry_tag(entry) != entry_tag(previous)));
            else
              assert (entry[E_MISMATCH] == (entry[E_GOOD] && ((in_take && entry_tag(entry) != current_tag) ||
                                                              (in_drop && entry_tag(entry) != drop_tag_reg))));
          end else if (up_second[k]) begin
            assert (entry[31:29] == 3'b010 && entry_tag(entry) == entry_tag(previous));
          end else begin
            assert (!entry[30] && entry_tag(entry) < 8'd4);
            if (k > 0)
              assert (entry_cut(entry) == (!entry_end(previous) && entry_tag(entry) != entry_tag(previous)));
            else if (in_take) assert (entry_cut(entry) == (entry_tag(entry) != current_tag));
            else if (in_drop) assert (entry_cut(entry) == (entry_tag(entry) != drop_tag_reg));
            if (entry_two(entry) && 4'(k + 1) == up_held_reg) assert (up_pending_reg);
          end
        end
      end
      if (up_pending_reg)
        lemma_up_hold : assert (up_held_reg != 0 && entry_two(up_view[up_held_reg-1]) &&
                                !up_second[up_held_reg-1] &&
                                u_dut.u_up.hold_tag_reg == entry_tag(up_view[up_held_reg-1]));
      if (up_held_reg > {3'd0, up_pending_reg}) begin
        entry = up_view[up_held_reg-up_pending_reg-1];
        lemma_up_frame : assert (u_dut.u_up.frame_reg == !entry_end(entry) &&
                                 (entry_end(entry) || u_dut.u_up.frame_tag_reg == entry_tag(entry)));
      end else begin
        lemma_up_frame_read : assert (u_dut.u_up.frame_reg == !in_boundary &&
                                      (in_boundary || u_dut.u_up.frame_tag_reg ==
                                       (in_take ? current_tag : drop_tag_reg)));
      end

      // Output stage and m_mon
      lemma_out_count : assert (out_buffered + {2'd0, out_port} == out_held_reg && out_buffered <= 3'd4);
      for (int k = 0; k < 5; k++) begin
        if (k < out_held_reg) begin
          assert (good_word(out_view[k][31:0]) &&
                                   out_view[k][32] == (out_view[k][31:30] == END) &&
                                   !(out_view[k][32] && out_view[k][33]));
          if (out_more[k]) assert (tag_of(out_view[k][31:0]) == out_tag[k]);
          if (out_view[k][32]) assert (out_view[k][`TAK_ME_ROADS] == out_roads[k]);
          if (road_follows(out_view[k][31:0]))
            assert (k + 1 < out_held_reg && out_view[k+1][31:30] == BITMAP &&
                                     out_view[k+1][33] == out_view[k][33]);
          if (out_view[k][31:30] == BITMAP) begin
            if (k > 0) assert (road_follows(out_view[k-1][31:0]));
            else assert (mon_pair_reg && out_view[0][33] == mon_pair_up_reg &&
                                                 tag_of(out_view[0][31:0]) == mon_pair_tag_reg);
          end
        end
      end
      lemma_out_pair_next : assert (!mon_pair_reg || (out_port && out_view[0][31:30] == BITMAP));
      lemma_mon_roads : assert (mon_frame_reg || mon_roads_reg == 13'd0);
      lemma_out_frame : assert (frame_pushed_reg == out_more[5] &&
                                (frame_pushed_reg || frame_push_roads_reg == 13'd0) &&
                                (!frame_pushed_reg || (frame_push_tag_reg == out_tag[5] &&
                                                       frame_push_roads_reg == out_roads[5])));
      if (out_track_reg)
        lemma_out_track : assert (out_ahead_reg < out_held_reg && out_view[out_ahead_reg] == out_track_word_reg);

      // Tracked words
      if (local_track_queued)
        lemma_local_track : assert ({1'b0, local_track_ahead_reg} < local_held_reg &&
                                    local_view[LOCAL_AW'(local_track_ahead_reg)] ==
                                        local_entry(local_track_up_reg, local_track_data) &&
                                    local_event[local_track_ahead_reg] == local_track_event_reg);
      if (local_track_reg)
        lemma_local_track_event : assert (event_tag_reg[local_track_event_reg] == tag_of(local_track_data) &&
                                          event_up_reg[local_track_event_reg] == local_track_up_reg &&
                                          good_word(local_track_data));
      if (local_track_reg && local_track_taken_reg)
        lemma_local_taken : assert (local_track_end && local_done_reg && merged_ends_reg == local_track_event_reg &&
                                    local_flushed_reg == local_track_data[`TAK_ME_FLUSHED] &&
                                    local_error_reg == local_track_data[`TAK_ME_ERROR]);
      if (up_track_reg)
        lemma_up_track : assert ({1'b0, up_track_ahead_reg} < up_held_reg &&
                                 up_view[UP_AW'(up_track_ahead_reg)] == up_track_entry_reg &&
                                 up_track_pending_reg == (up_pending_reg && 4'(up_track_ahead_reg) + 4'd1 == up_held_reg) &&
                                 (entry_end(up_track_entry_reg) ? up_track_entry_reg[23:0] == up_track_data_reg[23:0] :
                                  entry_word(up_track_entry_reg) == up_track_data_reg));
    end
  end
`endif

  // Covers
  reg joined_prev_reg;
  reg lost_prev_reg;
  reg mon_local_reg;
  reg mon_up_reg;
  reg [1:0] both_events_reg;
  always @(posedge clk) begin
    joined_prev_reg <= joined;
    lost_prev_reg   <= lost;
    if (!rst_n) begin
      mon_local_reg   <= 1'b0;
      mon_up_reg      <= 1'b0;
      both_events_reg <= 2'd0;
    end else if (mon_beat && m_mon_tlast) begin
      mon_local_reg <= 1'b0;
      mon_up_reg    <= 1'b0;
      if (mon_local_reg && mon_up_reg && both_events_reg != 2'd3)
        both_events_reg <= both_events_reg + 2'd1;
    end else if (mon_beat) begin
      if (m_mon_upstream) mon_up_reg <= 1'b1;
      else mon_local_reg <= 1'b1;
    end
  end

  wire mon_end = mon_beat && m_mon_tlast;

  `CHECK_NOW begin
    if (rst_n && rst_n_prev_reg && !first_reg) begin
      cover (mon_end && m_mon_tdata[24+`TAK_CF_FORM]);
      cover (mon_end && m_mon_tdata[24+`TAK_CF_TAG]);
      cover (mon_end && m_mon_tdata[24+`TAK_CF_TIMEOUT]);
      cover (mon_end && m_mon_tdata[24+`TAK_CF_COUNT]);
      cover (mon_end && m_mon_tdata[24+`TAK_CF_LOST]);
      cover (!joined_prev_reg && joined);
      cover (fire);
      cover (!lost_prev_reg && lost);
      cover (lost_prev_reg && !lost && !dp_flush);
      cover (out_close);
      cover (mon_end && both_events_reg == 2'd1 && mon_local_reg && mon_up_reg);
    end
  end

endmodule
