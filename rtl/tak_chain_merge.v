`include "tak_defs.vh"

// Event merge. The local queue head names the event being merged (tag t), and in every cycle
// we forward one whole packet of t from either queue, drop or consume one upstream item, and
// take the local end-event word. Once both sides have ended t, the merged end-event word goes
// out. A flush resets the merge and closes a merged frame that has sent a word.
module tak_chain_merge #(
    parameter LOCAL_COUNT_W = $clog2(`TAK_CHAIN_LOCAL_DEPTH) + 1
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            dp_flush,
    input  wire                            run,
    input  wire                            run_start,
    input  wire                            active_up,
    input  wire [`TAK_CHAIN_TIMEOUT_W-1:0] timeout,
    input  wire                            datapath_empty,
    input  wire                            local_valid,
    input  wire                            up_accept,
    // Local queue
    input  wire                            local_head_valid,
    input  wire [                    32:0] local_head,
    input  wire                            local_next_valid,
    input  wire [                    31:0] local_next_word,
    input  wire [       LOCAL_COUNT_W-1:0] local_count,
    output wire                            local_pop_one,
    output wire                            local_pop_two,
    // Upstream queue
    input  wire                            up_head_valid,
    input  wire [                    31:0] up_head,
    input  wire                            up_next_valid,
    input  wire [                    31:0] up_next,
    input  wire                            up_visible_empty,
    output wire                            up_pop_one,
    output wire                            up_pop_two,
    output wire                            up_idle,
    output wire [                     1:0] merge_drops,
    // Output stage
    input  wire                            out_room,
    input  wire                            out_drained,
    output wire                            out_push,
    output wire                            out_push_two,
    output wire [                    33:0] out_word_0,
    output wire [                    33:0] out_word_1,
    // Status
    output wire                            at_merge,
    output wire                            flush_busy,
    output wire                            lost,
    output wire                            joined,
    // Merge state and events for the checker
    output wire                            event_open,
    output wire                            event_up,
    output wire [          `TAK_TAG_W-1:0] event_tag,
    output wire                            local_done,
    output wire                            up_done,
    output wire                            end_push,
    output wire                            close_push,
    output wire                            timeout_fire,
    output wire                            lost_close,
    output wire                            up_missing,
    output wire                            up_cut,
    output wire                            up_end_taken
);

  // Upstream entry flags, as tak_chain_up packs them
  localparam E_FORM = 31;
  localparam E_KIND = 30;
  localparam E_CUT_END = 29;
  localparam E_MISMATCH = 25;
  localparam E_GOOD = 24;

  localparam [1:0] BOUNDARY = 2'd0;
  localparam [1:0] TAKE = 2'd1;
  localparam [1:0] DROP = 2'd2;

  localparam ROADS_W = `TAK_ME_ROADS_W;
  localparam [ROADS_W-1:0] ROADS_MAX = {ROADS_W{1'b1}};
  localparam WAIT_W = `TAK_CHAIN_TIMEOUT_W;
  localparam [WAIT_W-1:0] WAIT_MAX = {WAIT_W{1'b1}};

  // Event being merged
  reg event_open_reg;
  reg [`TAK_TAG_W-1:0] event_tag_reg;
  reg event_up_reg;
  reg local_done_reg;
  reg local_flushed_reg;
  reg local_error_reg;
  reg up_done_reg;
  reg up_flushed_reg;
  reg up_error_reg;
  reg up_chain_error_reg;
  reg [`TAK_CHAIN_FAULTS-1:0] faults_reg;
  reg [ROADS_W-1:0] roads_reg;
  reg [ROADS_W-1:0] up_roads_reg;
  reg frame_sent_reg;

  // Upstream read side
  reg [1:0] frame_state_reg;
  reg joined_reg;
  reg lost_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg prefer_up_reg;

  // Flush close
  reg flush_busy_reg;
  reg close_reg;
  reg [`TAK_TAG_W-1:0] close_tag_reg;
  reg [ROADS_W-1:0] close_roads_reg;

  wire enable = !dp_flush && !close_reg;

  // Local head
  wire [31:0] local_word = local_head[31:0];
  wire local_word_up = local_head[32];
  wire local_is_end = (local_word[`TAK_MON_TYPE] == `TAK_MON_T_END);
  wire local_is_road = (local_word[`TAK_MON_TYPE] == `TAK_MON_T_ROAD);
  wire local_two = local_is_road && local_word[`TAK_MR_BITMAP_FOLLOWS];
  wire [`TAK_TAG_W-1:0] local_tag = local_is_end ? local_word[`TAK_ME_TAG] : local_word[`TAK_MR_TAG];

  assign at_merge = event_open_reg || local_head_valid;
  wire [`TAK_TAG_W-1:0] tag = event_open_reg ? event_tag_reg : local_tag;
  wire up_enabled = event_open_reg ? event_up_reg : local_word_up;

  // Local side
  wire local_ours = local_head_valid && !(event_open_reg && local_done_reg);
  wire local_end = enable && local_ours && local_is_end;
  wire local_packet = enable && local_ours && !local_is_end && (!local_two || local_next_valid);

  // Upstream head, and packet words rebuilt with their kind and parity
  function [31:0] unpack;
    input [31:0] entry;
    begin
      unpack = {1'b0, entry[E_KIND], ^{entry[E_KIND], entry[28:0]}, entry[28:0]};
    end
  endfunction

  wire [31:0] up_word = unpack(up_head);
  wire [31:0] up_next_word = unpack(up_next);
  wire up_is_end = up_head[E_KIND] && up_head[E_CUT_END];
  wire up_form = up_head[E_FORM];
  wire up_cut_flag = !up_head[E_KIND] && up_head[E_CUT_END];
  wire up_good = up_head[E_GOOD];
  wire up_mismatch = up_head[E_MISMATCH];
  wire up_two = !up_is_end && up_word[`TAK_MR_BITMAP_FOLLOWS];
  wire [`TAK_TAG_W-1:0] up_tag = up_is_end ? up_word[`TAK_ME_TAG] : up_word[`TAK_MR_TAG];
  wire [`TAK_TAG_W-1:0] distance = up_tag - tag;
  wire equal = (distance == {`TAK_TAG_W{1'b0}});
  wire behind = distance[`TAK_TAG_W-1];
  wire ahead = !equal && !behind;
  wire up_has_tag = !up_is_end || up_good;

  wire in_boundary = (frame_state_reg == BOUNDARY);
  wire in_take = (frame_state_reg == TAKE);
  wire in_drop = (frame_state_reg == DROP);

  // Upstream decisions on a whole head item
  wire up_turn = enable && at_merge && up_enabled && !up_done_reg;
  wire head = up_turn && up_head_valid && (!up_two || up_next_valid);
  wire cut_here = head && !in_boundary && !up_is_end && up_cut_flag;
  wire take_packet = head && !up_is_end && ((in_boundary && equal) || (in_take && !up_cut_flag));
  wire drop_packet = head && !up_is_end && ((in_boundary && behind) || (in_drop && !up_cut_flag));
  wire take_end = head && up_is_end && (in_take || (in_boundary && up_good && equal));
  wire drop_end = head && up_is_end && (in_drop || (in_boundary && up_good && behind));
  wire tagless_end = head && up_is_end && in_boundary && !up_good;
  wire missing = head && in_boundary && up_has_tag && ahead;
  wire behind_start = head && in_boundary && up_has_tag && behind;
  wire end_fields = take_end && up_good && !up_mismatch;

  // Timeout and the lost upstream
  wire waiting = up_turn && event_open_reg && local_done_reg && up_visible_empty;
  wire lost_now = waiting && lost_reg;
  wire counting = waiting && !lost_reg && !up_accept;
  wire fire = counting && (timeout != {WAIT_W{1'b0}}) && (wait_reg >= timeout);

  // Pushes
  wire close_ready = enable && event_open_reg && local_done_reg && (up_done_reg || !event_up_reg);
  wire close_go = close_reg && out_room;
  wire end_go = close_ready && out_room;
  wire grant_up = take_packet && out_room && (!local_packet || prefer_up_reg);
  wire grant_local = local_packet && out_room && !grant_up;

  // A bad end word is never forwarded, so it is counted as dropped even where it ends t
  wire up_drop = drop_packet || drop_end || tagless_end || (take_end && !up_good);
  wire up_pop = grant_up || drop_packet || drop_end || take_end || tagless_end;
  wire up_ends = (cut_here && in_take) || take_end || tagless_end || missing || fire || lost_now;

  // Faults found this cycle
  wire [ROADS_W-1:0] up_count = up_word[`TAK_ME_ROADS];
  wire found_form = up_form && !(in_boundary && up_cut_flag) && (cut_here || up_pop);
  wire found_tag = joined_reg && ((cut_here && in_take) || (take_end && in_take && up_mismatch) ||
                                  ((behind_start || missing) && !lost_reg));
  wire found_count = end_fields && (up_count != ROADS_MAX) && (up_count != up_roads_reg);
  wire found_lost = lost_now || (missing && lost_reg);
  reg [`TAK_CHAIN_FAULTS-1:0] found;
  always @(*) begin
    found = {`TAK_CHAIN_FAULTS{1'b0}};
    found[`TAK_CF_FORM] = found_form;
    found[`TAK_CF_TAG] = found_tag;
    found[`TAK_CF_TIMEOUT] = fire;
    found[`TAK_CF_COUNT] = found_count;
    found[`TAK_CF_LOST] = found_lost;
  end

  // Merged end-event word and the flush close
  reg [31:0] end_word;
  always @(*) begin
    end_word = 32'd0;
    end_word[`TAK_MON_TYPE] = `TAK_MON_T_END;
    if (close_reg) begin
      end_word[`TAK_ME_TAG] = close_tag_reg;
      end_word[`TAK_ME_ROADS] = close_roads_reg;
      end_word[`TAK_ME_FLUSHED] = 1'b1;
    end else begin
      end_word[`TAK_ME_TAG] = event_tag_reg;
      end_word[`TAK_ME_ROADS] = roads_reg;
      end_word[`TAK_ME_FLUSHED] = local_flushed_reg || up_flushed_reg;
      end_word[`TAK_ME_ERROR] = local_error_reg || up_error_reg;
      end_word[`TAK_ME_CHAIN_ERROR] = up_chain_error_reg || (|faults_reg);
      end_word[`TAK_ME_FAULTS] = faults_reg;
    end
    end_word[`TAK_MON_PARITY] = ^end_word;
  end

  assign out_push = close_go || end_go || grant_up || grant_local;
  assign out_push_two = (grant_up && up_two) || (grant_local && local_two);
  assign out_word_0 = grant_up ? {1'b1, 1'b0, up_word} :
      grant_local ? {1'b0, 1'b0, local_word} : {1'b0, 1'b1, end_word};
  assign out_word_1 = grant_up ? {1'b1, 1'b0, up_next_word} : {1'b0, 1'b0, local_next_word};

  assign local_pop_one = local_end || (grant_local && !local_two);
  assign local_pop_two = grant_local && local_two;
  assign up_pop_one = up_pop && !up_two;
  assign up_pop_two = up_pop && up_two;
  assign merge_drops = up_drop ? (up_two ? 2'd2 : 2'd1) : 2'd0;

  wire road_sent = (grant_local && local_is_road) || grant_up;

  // Event state
  always @(posedge clk) begin
    if (!rst_n || dp_flush || end_go) begin
      event_open_reg <= 1'b0;
      local_done_reg <= 1'b0;
      local_flushed_reg <= 1'b0;
      local_error_reg <= 1'b0;
      up_done_reg <= 1'b0;
      up_flushed_reg <= 1'b0;
      up_error_reg <= 1'b0;
      up_chain_error_reg <= 1'b0;
      faults_reg <= {`TAK_CHAIN_FAULTS{1'b0}};
      roads_reg <= {ROADS_W{1'b0}};
      up_roads_reg <= {ROADS_W{1'b0}};
      frame_sent_reg <= 1'b0;
    end else begin
      if (enable && local_head_valid && !event_open_reg) begin
        event_open_reg <= 1'b1;
      end
      if (local_end) begin
        local_done_reg <= 1'b1;
        local_flushed_reg <= local_word[`TAK_ME_FLUSHED];
        local_error_reg <= local_word[`TAK_ME_ERROR];
      end
      if (up_ends) begin
        up_done_reg <= 1'b1;
      end
      if (end_fields) begin
        up_flushed_reg <= up_word[`TAK_ME_FLUSHED];
        up_error_reg <= up_word[`TAK_ME_ERROR];
        up_chain_error_reg <= up_word[`TAK_ME_CHAIN_ERROR];
      end
      faults_reg <= faults_reg | found;
      if (road_sent && roads_reg != ROADS_MAX) begin
        roads_reg <= roads_reg + 1'b1;
      end
      if (grant_up && up_roads_reg != ROADS_MAX) begin
        up_roads_reg <= up_roads_reg + 1'b1;
      end
      if (grant_up || grant_local) begin
        frame_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!event_open_reg) begin
      event_tag_reg <= local_tag;
      event_up_reg  <= local_word_up;
    end
  end

  // Upstream read side
  always @(posedge clk) begin
    if (!rst_n || dp_flush || up_idle) begin
      frame_state_reg <= BOUNDARY;
    end else if (grant_up) begin
      frame_state_reg <= TAKE;
    end else if (drop_packet) begin
      frame_state_reg <= DROP;
    end else if (take_end || drop_end || cut_here) begin
      frame_state_reg <= BOUNDARY;
    end else if (fire && in_take) begin
      frame_state_reg <= DROP;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      joined_reg <= 1'b0;
      lost_reg <= 1'b0;
      wait_reg <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      prefer_up_reg <= 1'b0;
    end else begin
      if (run_start) begin
        joined_reg <= 1'b0;
      end else if (grant_up || take_end) begin
        joined_reg <= 1'b1;
      end
      if (fire) begin
        lost_reg <= 1'b1;
      end else if (grant_up || take_end || missing) begin
        lost_reg <= 1'b0;
      end
      if (up_accept || fire) begin
        wait_reg <= {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end else if (counting && wait_reg != WAIT_MAX) begin
        wait_reg <= wait_reg + 1'b1;
      end
      if (grant_up) begin
        prefer_up_reg <= 1'b0;
      end else if (grant_local) begin
        prefer_up_reg <= 1'b1;
      end
    end
  end

  // Flush
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_busy_reg <= 1'b0;
      close_reg <= 1'b0;
    end else if (dp_flush) begin
      flush_busy_reg <= 1'b1;
      close_reg <= frame_sent_reg;
    end else if (close_go) begin
      close_reg <= 1'b0;
    end else if (!close_reg && out_drained) begin
      flush_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dp_flush) begin
      close_tag_reg   <= event_tag_reg;
      close_roads_reg <= roads_reg;
    end
  end

  // Upstream idle
  wire no_local = !at_merge && (local_count == {LOCAL_COUNT_W{1'b0}}) && !local_valid &&
      datapath_empty;
  assign up_idle = (at_merge && !up_enabled) || (no_local && (!run || !active_up));

  assign flush_busy = dp_flush || flush_busy_reg;
  assign lost = lost_reg;
  assign joined = joined_reg;
  assign event_open = event_open_reg;
  assign event_up = event_up_reg;
  assign event_tag = event_tag_reg;
  assign local_done = local_done_reg;
  assign up_done = up_done_reg;
  assign end_push = end_go;
  assign close_push = close_go;
  assign timeout_fire = fire;
  assign lost_close = found_lost;
  assign up_missing = missing;
  assign up_cut = cut_here && in_take;
  assign up_end_taken = take_end || tagless_end;

endmodule
