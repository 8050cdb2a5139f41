// Ingress port and IG stream checker
`include "tak_defs.vh"

module tak_ingress_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              dp_flush,
    input logic                              flush_busy,
    input logic                              run,
    input logic [           `TAK_LAYERS-1:0] s_hit_tvalid,
    input logic [           `TAK_LAYERS-1:0] s_hit_tready,
    input logic [`TAK_LAYERS*`TAK_TAG_W-1:0] s_hit_tuser,
    input logic [           `TAK_LAYERS-1:0] s_hit_tlast,
    input logic [           `TAK_LAYERS-1:0] push,
    input logic [           `TAK_LAYERS-1:0] push_mode,
    input logic [            `TAK_TAG_W-1:0] stop_tag,
    input logic                              stop_valid,
    input logic                              forgetting,
    input logic [           `TAK_LAYERS-1:0] end_valid,
    input logic [`TAK_LAYERS*`TAK_TAG_W-1:0] end_tags,
    input logic [            `TAK_TAG_W-1:0] expected_tag,
    input logic                              expected_known,
    input logic [           `TAK_LAYERS-1:0] stop_finish,
    input logic                              pend_valid,
    input logic                              pend_taken,
    input logic [                       3:0] idle_drops,
    input logic                              ig_valid,
    input logic [           `TAK_KIND_W-1:0] ig_kind,
    input logic [           `TAK_LAYERS-1:0] ig_lane_valid,
    input logic [ `TAK_LAYERS*`TAK_IL_W-1:0] ig_data,
    input logic [           `TAK_LAYERS-1:0] tap_valid,
    input logic [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_tag,
    input logic [`TAK_LAYERS*`TAK_TAG_W-1:0] tap_event,
    input logic [           `TAK_LAYERS-1:0] tap_first,
    input logic                              idle
);

  default clocking cb @(posedge clk);
  endclocking

  // No transfer while in reset or flushing
  a_reset_ready :
  assert property (!rst_n |-> s_hit_tready == '0);
  a_flush_ready :
  assert property (disable iff (!rst_n) flush_busy |-> s_hit_tready == '0);

  // Pending set taken only while one is pending
  a_taken :
  assert property (disable iff (!rst_n) pend_taken |-> pend_valid);

  a_idle_drops :
  assert property (disable iff (!rst_n) idle_drops <= 4'd8);

  // Lanes only on hit items, and a hit item carries at least one hit
  a_lanes_kind :
  assert property (disable iff (!rst_n) ig_valid && ig_kind != `TAK_K_DATA |-> ig_lane_valid == '0);
  a_lanes_quiet :
  assert property (disable iff (!rst_n) !ig_valid |-> ig_lane_valid == '0);
  a_lanes_any :
  assert property (disable iff (!rst_n) ig_valid && ig_kind == `TAK_K_DATA |-> ig_lane_valid != '0);
  a_kind :
  assert property (disable iff (!rst_n) ig_valid |-> ig_kind != 2'd3);
  a_idle :
  assert property (disable iff (!rst_n) idle |-> !ig_valid);

  // Framing: HDR, hits, TRL; a flush drops the open frame
  logic open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) open_reg <= 1'b0;
    else if (ig_valid && ig_kind == `TAK_K_HDR) open_reg <= 1'b1;
    else if (ig_valid && ig_kind == `TAK_K_TRL) open_reg <= 1'b0;
  end
  a_frame_hdr :
  assert property (disable iff (!rst_n || dp_flush) ig_valid && ig_kind == `TAK_K_HDR |-> !open_reg);
  a_frame_body :
  assert property (disable iff (!rst_n || dp_flush) ig_valid && ig_kind != `TAK_K_HDR |-> open_reg);
  a_flush_quiet :
  assert property (disable iff (!rst_n) dp_flush |=> !ig_valid);

  // Event of each pop for the spy, judged from the IG framing. An event is current from the
  // cycle its header leaves up to the cycle before the one in which the ingress ends it. That
  // last cycle shows only as the trailer one cycle later, so each pop is judged a cycle late.
  wire ig_hdr = ig_valid && ig_kind == `TAK_K_HDR;
  wire ig_trl = ig_valid && ig_kind == `TAK_K_TRL;
  wire frame_open = ig_hdr || (open_reg && !ig_trl);
  logic [`TAK_TAG_W-1:0] frame_tag_reg;
  logic [`TAK_TAG_W-1:0] frame_tag;
  logic last_open_reg;
  logic [`TAK_TAG_W-1:0] last_frame_tag_reg;
  logic [`TAK_LAYERS-1:0] last_valid_reg;
  logic [`TAK_LAYERS-1:0] last_first_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] last_tag_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] last_event_reg;
  // Layers with a current pop in the event before the pop being judged
  logic [`TAK_LAYERS-1:0] popped_reg;

  assign frame_tag = ig_hdr ? ig_data[`TAK_D_TAG] : frame_tag_reg;
  wire pop_current = last_open_reg && !ig_trl;

  always_ff @(posedge clk) begin
    if (ig_hdr) frame_tag_reg <= ig_data[`TAK_D_TAG];
    last_open_reg      <= rst_n && frame_open;
    last_frame_tag_reg <= frame_tag;
    last_valid_reg     <= rst_n ? tap_valid : '0;
    last_first_reg     <= tap_first;
    last_tag_reg       <= tap_tag;
    last_event_reg     <= tap_event;
    if (!rst_n || ig_hdr) popped_reg <= '0;
    else if (pop_current) popped_reg <= popped_reg | last_valid_reg;
  end

  for (genvar l = 0; l < `TAK_LAYERS; l++) begin : g_tap
    wire [`TAK_TAG_W-1:0] event_seen = last_event_reg[l*`TAK_TAG_W+:`TAK_TAG_W];
    wire [`TAK_TAG_W-1:0] own_tag = last_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W];
    a_tap_event :
    assert property (disable iff (!rst_n)
        last_valid_reg[l] |-> event_seen == (pop_current ? last_frame_tag_reg : own_tag));
    a_tap_first :
    assert property (disable iff (!rst_n)
        last_valid_reg[l] |-> last_first_reg[l] == (pop_current && !popped_reg[l]));
  end

  // Expected tag from the IG framing. The header leaves in the cycle in which its tag becomes E,
  // and the trailer in the cycle in which E moves on to the next tag. E is known from the first
  // header after the reset, a flush or a forget, and reads 0 while it is not known.
  logic e_known_reg;
  logic [`TAK_TAG_W-1:0] e_tag_reg;
  wire e_known = ig_hdr || e_known_reg;
  wire [`TAK_TAG_W-1:0] e_tag = ig_hdr ? ig_data[`TAK_D_TAG] :
      ig_trl ? frame_tag_reg + 1'b1 : e_tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush || forgetting) e_known_reg <= 1'b0;
    else e_known_reg <= e_known;
    e_tag_reg <= e_tag;
  end

  a_expected_tag :
  assert property (disable iff (!rst_n)
      expected_known == e_known && expected_tag == (e_known ? e_tag : '0));

  // Stop at the common boundary. Each word is judged in the cycle after it is taken, with run as
  // it was when it was taken. The tlast of the stop tag is an end-event word with that tag, or
  // one that ends an event whose first word had it. A pushing layer leaves push mode at that
  // tlast, pushed or dropped, and drops any other later word and stays. A layer out of push mode
  // owes its words at or before the stop tag until it has taken, while run was clear, that tlast
  // or a later word. What a layer has taken counts from the cycle in which the stop tag last
  // changed, so a run set that pushes nothing does not wipe it. A layer whose last pushed word is
  // the stop tag's tlast owes nothing either, as it may have pushed that tlast before the tag
  // became the stop tag.
  logic [`TAK_LAYERS-1:0] judged_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] judged_tag_reg;
  logic [`TAK_LAYERS-1:0] judged_last_reg;
  logic run_seen_reg;
  logic [`TAK_LAYERS-1:0] inside_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] first_reg;
  logic [`TAK_LAYERS-1:0] stop_done_reg;
  logic [`TAK_LAYERS-1:0] pushed_own_end_reg;
  logic [`TAK_LAYERS-1:0] pushed_first_end_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] pushed_tag_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] pushed_first_reg;
  logic [`TAK_LAYERS-1:0] kept_valid_reg;
  logic [`TAK_LAYERS-1:0] kept_early_reg;
  logic [`TAK_LAYERS-1:0] aged_due_reg;
  logic [`TAK_LAYERS-1:0] kept_ahead_reg;
  logic [`TAK_LAYERS*`TAK_TAG_W-1:0] kept_tag_reg;
  logic [`TAK_TAG_W-1:0] stop_tag_seen_reg;
  logic stop_valid_seen_reg;

  always_ff @(posedge clk) begin
    judged_reg      <= rst_n ? (s_hit_tvalid & s_hit_tready) : '0;
    judged_tag_reg  <= s_hit_tuser;
    judged_last_reg <= s_hit_tlast;
    run_seen_reg    <= rst_n && run;
    stop_tag_seen_reg   <= stop_tag;
    stop_valid_seen_reg <= rst_n && stop_valid;
  end

  wire stop_changed = (stop_tag != stop_tag_seen_reg) || (stop_valid != stop_valid_seen_reg);
  // Out of push mode, or leaving it at this boundary
  logic [`TAK_LAYERS-1:0] stopped;

  for (genvar l = 0; l < `TAK_LAYERS; l++) begin : g_stop
    wire [`TAK_TAG_W-1:0] tag = judged_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W];
    wire [`TAK_TAG_W-1:0] first = inside_reg[l] ? first_reg[l*`TAK_TAG_W+:`TAK_TAG_W] : tag;
    wire [`TAK_TAG_W-1:0] distance = tag - stop_tag;
    wire at_or_before = (distance == '0) || distance[`TAK_TAG_W-1];
    wire stopping = judged_reg[l] && !run_seen_reg && stop_valid;
    wire stop_last = judged_last_reg[l] && (tag == stop_tag || first == stop_tag);
    wire taken_done = stop_done_reg[l] && !stop_changed;
    wire own_pushed = pushed_own_end_reg[l] && pushed_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W] == stop_tag;
    wire first_pushed = pushed_first_end_reg[l] &&
        pushed_first_reg[l*`TAK_TAG_W+:`TAK_TAG_W] == stop_tag;
    wire stop_pushed = own_pushed || first_pushed;
    wire done = stop_pushed || (taken_done && !push_mode[l]);
    assign stopped[l] = !push_mode[l] || (!run_seen_reg && stop_pushed && !inside_reg[l]);
    wire [`TAK_TAG_W-1:0] first_lead = first - e_tag;
    wire taking = judged_reg[l] && judged_last_reg[l] && (run_seen_reg || stop_valid) &&
        !(e_known && first_lead[`TAK_TAG_W-1]);
    wire [`TAK_TAG_W-1:0] kept_lead = kept_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W] - e_tag;
    wire kept_behind = kept_valid_reg[l] && e_known && kept_lead[`TAK_TAG_W-1];
    // A tag taken while E was not known counts only up to the ahead limit of the first E
    wire kept_far = kept_early_reg[l] && e_known && kept_lead > `TAK_TAG_AHEAD_LIMIT;
    wire kept_live = kept_valid_reg[l] && !kept_far;
    // Each tag of a pushed tlast stops counting once the stop tag has passed it
    wire own_behind = stop_valid && pushed_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W] - stop_tag >= 8'd128;
    wire first_behind = stop_valid && pushed_first_reg[l*`TAK_TAG_W+:`TAK_TAG_W] - stop_tag >= 8'd128;
    wire [`TAK_TAG_W-1:0] end_lead = end_tags[l*`TAK_TAG_W+:`TAK_TAG_W] - e_tag;
    wire end_behind = end_valid[l] && e_known && end_lead[`TAK_TAG_W-1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inside_reg[l]    <= 1'b0;
        stop_done_reg[l] <= 1'b0;
      end else begin
        if (judged_reg[l]) inside_reg[l] <= !judged_last_reg[l];
        if (judged_reg[l] && !inside_reg[l]) first_reg[l*`TAK_TAG_W+:`TAK_TAG_W] <= tag;
        stop_done_reg[l] <= taken_done ||
            (stopping && (stop_last || (!at_or_before && !push_mode[l])));
      end
      if (!rst_n || dp_flush || forgetting) begin
        pushed_own_end_reg[l]   <= 1'b0;
        pushed_first_end_reg[l] <= 1'b0;
      end else if (push[l]) begin
        pushed_own_end_reg[l]   <= judged_last_reg[l];
        pushed_first_end_reg[l] <= judged_last_reg[l];
        pushed_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W] <= tag;
        pushed_first_reg[l*`TAK_TAG_W+:`TAK_TAG_W] <= first;
      end else begin
        if (own_behind) pushed_own_end_reg[l] <= 1'b0;
        if (first_behind) pushed_first_end_reg[l] <= 1'b0;
      end
      // The remembered end tag, the event's, taken only from live traffic and at or after E, and
      // dropped once E has passed it
      if (!rst_n || dp_flush || forgetting) begin
        kept_valid_reg[l] <= 1'b0;
      end else if (taking) begin
        kept_valid_reg[l] <= 1'b1;
        kept_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W] <= first;
      end else if (kept_behind || kept_far) begin
        kept_valid_reg[l] <= 1'b0;
      end
      if (!rst_n) kept_early_reg[l] <= 1'b0;
      else if (taking) kept_early_reg[l] <= !e_known;
      else if (e_known) kept_early_reg[l] <= 1'b0;
    end

    a_stop_owed :
    assert property (disable iff (!rst_n)
        stopping && at_or_before && !done && (!inside_reg[l] || push_mode[l]) &&
        !flush_busy && !dp_flush |-> push[l]);
    a_stop_later :
    assert property (disable iff (!rst_n)
        judged_reg[l] && !run_seen_reg && (!stop_valid || done || !at_or_before) |->
        !push[l]);
    // A pushing layer leaves at the stop tag's tlast, whatever its own tag
    a_stop_leaves :
    assert property (disable iff (!rst_n)
        stopping && stop_last && (push_mode[l] || push[l]) |=> !push_mode[l]);
    // A pushing layer whose newest pushed word is the stop tag's tlast has passed the stop tag
    // from the first cycle of the stop, so a word judged then does not take it back
    a_stop_gone :
    assert property (disable iff (!rst_n)
        !run_seen_reg && stop_valid && push_mode[l] && stop_pushed && !inside_reg[l]
        |-> !push[l] ##1 !push_mode[l]);
    // The same at a stop tag that only one of the tlast's two tags carries, as when a pushing
    // layer dropped the event's first word at an earlier stop
    wire one_tag = own_pushed != first_pushed;
    c_stop_one_tag :
    cover property (!run_seen_reg && stop_valid && push_mode[l] && one_tag && !inside_reg[l]);
    c_stop_one_tag_word :
    cover property (!run_seen_reg && stop_valid && push_mode[l] && one_tag && !inside_reg[l] &&
                    judged_reg[l]);
    a_stop_one_tag :
    assert property (disable iff (!rst_n)
        !run_seen_reg && stop_valid && push_mode[l] && one_tag && !inside_reg[l] |->
        !push[l] ##1 !push_mode[l]);
    // Any other later word costs a pushing layer that word alone
    a_stop_stays :
    assert property (disable iff (!rst_n)
        stopping && !at_or_before && !stop_last && push_mode[l] && !stop_pushed && !dp_flush
        |=> push_mode[l]);
    // Nothing is pushed for a stop before a word has been pushed since the reset, a flush or the
    // forgetting of the expected tag
    a_stop_no_tag :
    assert property (disable iff (!rst_n) push[l] && !stop_valid |-> run_seen_reg);
    a_end_tag :
    assert property (disable iff (!rst_n)
        end_valid[l] == kept_live && (!end_valid[l] ||
        end_tags[l*`TAK_TAG_W+:`TAK_TAG_W] == kept_tag_reg[l*`TAK_TAG_W+:`TAK_TAG_W]));
    // A remembered tag that reads before a known E is gone in the next cycle, unless a newer
    // end-event word gives the port a tag in between. The cycle before is registered here,
    // because the same check written with |=> failed in cycles whose antecedent was false.
    always_ff @(posedge clk) aged_due_reg[l] <= rst_n && end_behind && !taking;
    a_end_aged :
    assert property (disable iff (!rst_n) aged_due_reg[l] |-> !end_valid[l]);
    // A stop finishes a layer, a cycle after it finds it ready, only on a tag that E has not
    // passed. The kept tag ages by the rule, so a tag that has come round to read as at or after
    // E again does not count.
    always_ff @(posedge clk)
      kept_ahead_reg[l] <= kept_live && e_known && !kept_lead[`TAK_TAG_W-1];
    a_stop_end_tag :
    assert property (disable iff (!rst_n || dp_flush) stop_finish[l] |-> kept_ahead_reg[l]);
  end

  // Words in each FIFO
  int fifo_words[`TAK_LAYERS];
  always_ff @(posedge clk) begin
    for (int l = 0; l < `TAK_LAYERS; l++) begin
      if (!rst_n || dp_flush) fifo_words[l] <= 0;
      else fifo_words[l] <= fifo_words[l] + int'(push[l]) - int'(tap_valid[l]);
    end
  end

  logic fifos_empty;
  always_comb begin
    fifos_empty = 1'b1;
    for (int l = 0; l < `TAK_LAYERS; l++) if (fifo_words[l] != 0) fifos_empty = 1'b0;
  end

  // The expected tag is forgotten in exactly the cycles in which run is clear, no event is open,
  // every layer is out of push mode or leaving it, and no word is in a FIFO or being pushed. A
  // word that is being dropped does not hold it back.
  wire forget_state = !run_seen_reg && !frame_open && (&stopped) && fifos_empty && push == '0;
  a_forget :
  assert property (disable iff (!rst_n) forgetting == forget_state);

  // Push mode only with a stop tag
  a_push_mode_tag :
  assert property (disable iff (!rst_n) push_mode != '0 |-> stop_valid);

  // The stop tag is forgotten with the expected tag and taken again only from a push
  a_newest_forgotten :
  assert property (disable iff (!rst_n) forgetting |=> !stop_valid);
  a_newest_push :
  assert property (disable iff (!rst_n) stop_valid && !$past(stop_valid) |-> $past(|push));

endmodule

bind tak_ingress tak_ingress_chk u_chk (
    .*,
    .stop_finish(u_event.stop_finish)
);
