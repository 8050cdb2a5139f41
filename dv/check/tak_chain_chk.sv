// Road chain merge checker
`include "tak_defs.vh"

module tak_chain_chk #(
    parameter LOCAL_DEPTH = `TAK_CHAIN_LOCAL_DEPTH,
    parameter UP_DEPTH    = `TAK_CHAIN_UP_DEPTH
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         dp_flush,
    input logic                         flushing,
    input logic                         flush_busy,
    input logic                         lost,
    input logic                         joined,
    input logic                         idle_drop,
    input logic [                  1:0] drop_count,
    // Ports
    input logic                         local_valid,
    input logic                         local_ready,
    input logic [                 31:0] s_chain_tdata,
    input logic                         s_chain_tlast,
    input logic                         s_chain_tvalid,
    input logic                         s_chain_tready,
    input logic [                 31:0] m_mon_tdata,
    input logic                         m_mon_tlast,
    input logic                         m_mon_tvalid,
    input logic                         m_mon_tready,
    input logic                         m_mon_upstream,
    // Local queue
    input logic                         local_push,
    input logic [                 31:0] local_data,
    input logic                         local_up,
    input logic                         local_full,
    input logic [$clog2(LOCAL_DEPTH):0] local_count,
    input logic                         local_head_valid,
    input logic [                 32:0] local_head,
    input logic                         local_next_valid,
    input logic [                 32:0] local_next,
    input logic                         local_pop_one,
    input logic                         local_pop_two,
    // Upstream queue
    input logic                         up_accept,
    input logic                         up_idle,
    input logic                         up_clear,
    input logic                         up_push,
    input logic [                 31:0] up_push_data,
    input logic                         up_discard,
    input logic                         up_commit,
    input logic                         up_full,
    input logic [   $clog2(UP_DEPTH):0] up_count,
    input logic                         up_visible_empty,
    input logic                         up_head_valid,
    input logic [                 31:0] up_head,
    input logic                         up_next_valid,
    input logic [                 31:0] up_next,
    input logic                         up_pop_one,
    input logic                         up_pop_two,
    input logic [                  1:0] merge_drops,
    // Merge and output stage
    input logic                         out_push,
    input logic                         out_push_two,
    input logic [                 33:0] out_word_0,
    input logic [                 33:0] out_word_1,
    input logic                         event_open,
    input logic                         event_up,
    input logic [       `TAK_TAG_W-1:0] event_tag,
    input logic                         local_done,
    input logic                         up_done,
    input logic                         end_push,
    input logic                         close_push,
    input logic                         timeout_fire,
    input logic                         lost_close,
    input logic                         up_missing,
    input logic                         up_cut,
    input logic                         up_end_taken
);

  localparam LOCAL_W = $clog2(LOCAL_DEPTH);
  localparam UP_W = $clog2(UP_DEPTH);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Port handshakes
  a_mon_hold :
  assert property (m_mon_tvalid && !m_mon_tready |=> m_mon_tvalid && $stable(
      {m_mon_tdata, m_mon_tlast, m_mon_upstream}
  ));
  a_mon_parity :
  assert property (m_mon_tvalid |-> !(^m_mon_tdata));
  a_mon_tlast :
  assert property (m_mon_tvalid |-> m_mon_tlast == (m_mon_tdata[31:30] == `TAK_MON_T_END));
  a_mon_kind :
  assert property (m_mon_tvalid |-> m_mon_tdata[31:30] != 2'd3);
  a_chain_ready :
  assert property (s_chain_tready |-> !up_full && !flushing);
  a_local_ready :
  assert property (local_ready |-> !local_full);

  // Queue bounds
  a_local_bound :
  assert property (local_count <= LOCAL_DEPTH);
  a_up_bound :
  assert property (up_count <= UP_DEPTH);
  a_local_underflow :
  assert property (local_pop_one || local_pop_two |-> local_head_valid);
  a_local_underflow_two :
  assert property (local_pop_two |-> local_next_valid);
  a_up_underflow :
  assert property (up_pop_one || up_pop_two |-> up_head_valid);
  a_up_underflow_two :
  assert property (up_pop_two |-> up_next_valid);
  a_pops :
  assert property (!(local_pop_one && local_pop_two) && !(up_pop_one && up_pop_two));
  a_idle_queue :
  assert property (up_idle |-> !up_push ##1 up_count == '0);

  // Local queue against a shadow copy, so its words leave whole and in order
  logic [32:0] local_shadow[LOCAL_DEPTH];
  logic [LOCAL_W-1:0] local_wr, local_rd;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      local_wr <= '0;
      local_rd <= '0;
    end else begin
      if (local_push) begin
        local_shadow[local_wr] <= {local_up, local_data};
        local_wr <= local_wr + 1'b1;
      end
      local_rd <= local_rd + LOCAL_W'(local_pop_one) + LOCAL_W'(2 * local_pop_two);
    end
  end
  a_local_head :
  assert property (local_head_valid |-> local_head == local_shadow[local_rd]);
  a_local_next :
  assert property (local_next_valid |-> local_next == local_shadow[local_rd+1'b1]);

  // Upstream queue against a shadow with the same commit and discard. The shadow keeps each
  // word as it came on s_chain beside its packed entry, so the forwarded words are checked
  // against the port and not against the unpacking.
  typedef struct packed {
    logic last;
    logic [31:0] word;
    logic [31:0] entry;
  } up_slot_t;
  up_slot_t up_shadow[UP_DEPTH];
  logic [UP_W-1:0] up_wr, up_visible, up_rd;
  logic [UP_W-1:0] up_wr_addr;
  assign up_wr_addr = up_discard ? up_visible : up_wr;
  always_ff @(posedge clk) begin
    if (!rst_n || up_clear) begin
      up_wr <= '0;
      up_visible <= '0;
      up_rd <= '0;
    end else begin
      if (up_push) up_shadow[up_wr_addr] <= '{s_chain_tlast, s_chain_tdata, up_push_data};
      up_wr <= up_wr_addr + UP_W'(up_push);
      if (up_commit) up_visible <= up_wr_addr + UP_W'(up_push);
      up_rd <= up_rd + UP_W'(up_pop_one) + UP_W'(2 * up_pop_two);
    end
  end
  a_up_head :
  assert property (up_head_valid |-> up_head == up_shadow[up_rd].entry);
  a_up_next :
  assert property (up_next_valid |-> up_next == up_shadow[up_rd+1'b1].entry);
  a_up_overflow :
  assert property (up_push |-> !up_full);
  a_up_one_pending :
  assert property (UP_W'(up_wr - up_visible) <= 1);
  a_up_push_accepted :
  assert property (up_push |-> up_accept);
  a_up_packet_good :
  assert property (up_push && !s_chain_tlast |-> !(^s_chain_tdata) && !s_chain_tdata[31]);

  up_slot_t up_head_slot, up_next_slot;
  logic up_head_good_end;
  assign up_head_slot = up_shadow[up_rd];
  assign up_next_slot = up_shadow[up_rd+1'b1];
  assign up_head_good_end = up_head_slot.last && !(^up_head_slot.word) &&
      up_head_slot.word[31:30] == `TAK_MON_T_END;

  // Forwarded words are the queue heads that are popped, whole packets only
  logic out_local, out_up, out_pair;
  assign out_local = out_push && !out_word_0[33] && !out_word_0[32];
  assign out_up = out_push && out_word_0[33];
  assign out_pair = (out_word_0[31:30] == `TAK_MON_T_ROAD) && out_word_0[`TAK_MR_BITMAP_FOLLOWS];
  a_forward_local :
  assert property (out_local |-> out_word_0[31:0] == local_head[31:0] &&
                   (out_push_two ? local_pop_two && out_word_1[31:0] == local_next[31:0] &&
                    !out_word_1[33] : local_pop_one));
  a_forward_up :
  assert property (out_up |-> out_word_0[31:0] == up_head_slot.word && !up_head_slot.last &&
                   (out_push_two ? up_pop_two && out_word_1[31:0] == up_next_slot.word &&
                    out_word_1[33] : up_pop_one));
  a_forward_pair :
  assert property (out_push && !out_word_0[32] |-> out_push_two == out_pair);
  a_forward_bitmap :
  assert property (out_push_two |-> out_word_1[31:30] == `TAK_MON_T_BITMAP &&
                   out_word_1[`TAK_MB_TAG] == out_word_0[`TAK_MR_TAG]);

  // Every pop is forwarded, counted as dropped or a good end word that ends the upstream side
  logic local_popped, up_popped;
  logic [1:0] up_pop_words;
  assign local_popped = local_pop_one || local_pop_two;
  assign up_popped = up_pop_one || up_pop_two;
  assign up_pop_words = up_pop_two ? 2'd2 : {1'b0, up_pop_one};
  a_local_use :
  assert property (local_popped |-> out_local || local_head[31:30] == `TAK_MON_T_END);
  a_up_use :
  assert property (up_popped && !out_up |->
                   (merge_drops == up_pop_words) != (up_end_taken && up_head_good_end));
  a_up_drop :
  assert property (merge_drops != 2'd0 |-> up_popped && !out_up && merge_drops == up_pop_words);
  a_up_end_taken :
  assert property (up_end_taken |-> up_popped && up_head_slot.last ##1 up_done);

  // The merged end-event word waits for both sides of its event
  a_end_both :
  assert property (end_push |-> event_open && local_done && (up_done || !event_up));
  a_end_word :
  assert property (end_push |-> out_push && !out_push_two && out_word_0[32] &&
                   out_word_0[`TAK_ME_TAG] == event_tag);
  a_end_local :
  assert property (end_push && !event_up |-> out_word_0[28:23] == '0);
  a_up_done_reason :
  assert property (!up_done && event_open ##1 up_done && event_open |-> $past(
      up_cut || up_missing || timeout_fire || lost_close || up_end_taken
  ));
  a_timeout_wait :
  assert property (timeout_fire |-> local_done && up_visible_empty && !lost && !up_accept);
  a_lost_close :
  assert property (lost_close |-> lost);
  a_close_flush :
  assert property (close_push |-> flush_busy && out_word_0[`TAK_ME_FLUSHED]);
  a_flush_ready :
  assert property (flushing || dp_flush |-> !s_chain_tready);
  a_idle_drop :
  assert property (idle_drop |-> $past(up_idle && up_accept));

  // m_mon against a shadow of the output stage, which a flush leaves alone
  logic [33:0] out_shadow[8];
  logic [2:0] out_wr, out_rd;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr <= '0;
      out_rd <= '0;
    end else begin
      if (out_push) out_shadow[out_wr] <= out_word_0;
      if (out_push && out_push_two) out_shadow[out_wr+1'b1] <= out_word_1;
      out_wr <= out_wr + (out_push ? (out_push_two ? 3'd2 : 3'd1) : 3'd0);
      out_rd <= out_rd + 3'(m_mon_tvalid && m_mon_tready);
    end
  end
  a_out_order :
  assert property (m_mon_tvalid && m_mon_tready |->
                   {m_mon_upstream, m_mon_tlast, m_mon_tdata} == out_shadow[out_rd]);
  a_out_bound :
  assert property (3'(out_wr - out_rd) <= 3'd5);

  // Frames on m_mon: one tag, whole packets, and a count of the road words sent
  logic frame_open, pair_open, pair_source;
  logic [7:0] frame_tag, pair_tag;
  logic [12:0] roads_seen;
  wire mon_beat = m_mon_tvalid && m_mon_tready;
  wire [1:0] mon_kind = m_mon_tdata[31:30];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      pair_open  <= 1'b0;
      roads_seen <= '0;
    end else if (mon_beat) begin
      pair_open <= (mon_kind == `TAK_MON_T_ROAD) && m_mon_tdata[`TAK_MR_BITMAP_FOLLOWS];
      pair_source <= m_mon_upstream;
      pair_tag <= m_mon_tdata[`TAK_MR_TAG];
      if (m_mon_tlast) begin
        frame_open <= 1'b0;
        roads_seen <= '0;
      end else begin
        frame_open <= 1'b1;
        frame_tag  <= m_mon_tdata[`TAK_MR_TAG];
        if (mon_kind == `TAK_MON_T_ROAD && roads_seen != 13'h1FFF) roads_seen <= roads_seen + 1'b1;
      end
    end
  end
  a_pair_next :
  assert property (pair_open |-> m_mon_tvalid);
  a_pair_whole :
  assert property (pair_open && m_mon_tvalid |-> mon_kind == `TAK_MON_T_BITMAP &&
                   m_mon_upstream == pair_source && m_mon_tdata[`TAK_MB_TAG] == pair_tag);
  a_frame_tag :
  assert property (m_mon_tvalid && frame_open |->
                   (m_mon_tlast ? m_mon_tdata[`TAK_ME_TAG] : m_mon_tdata[`TAK_MR_TAG]) == frame_tag);
  a_frame_count :
  assert property (m_mon_tvalid && m_mon_tlast |-> m_mon_tdata[`TAK_ME_ROADS] == roads_seen);
  a_chain_error :
  assert property (m_mon_tvalid && m_mon_tlast && |m_mon_tdata[`TAK_ME_FAULTS] |->
                   m_mon_tdata[`TAK_ME_CHAIN_ERROR]);
  a_end_not_upstream :
  assert property (m_mon_tvalid && m_mon_tlast |-> !m_mon_upstream);

  // Cover points
  wire mon_end = m_mon_tvalid && m_mon_tready && m_mon_tlast;
  c_form :
  cover property (mon_end && m_mon_tdata[24+`TAK_CF_FORM]);
  c_tag :
  cover property (mon_end && m_mon_tdata[24+`TAK_CF_TAG]);
  c_timeout :
  cover property (mon_end && m_mon_tdata[24+`TAK_CF_TIMEOUT]);
  c_count :
  cover property (mon_end && m_mon_tdata[24+`TAK_CF_COUNT]);
  c_lost_fault :
  cover property (mon_end && m_mon_tdata[24+`TAK_CF_LOST]);
  c_join :
  cover property (!joined ##1 joined);
  c_lost :
  cover property (!lost ##1 lost);
  c_rejoin :
  cover property (lost ##1 !lost && !dp_flush);
  c_timeout_fire :
  cover property (timeout_fire);
  c_missing :
  cover property (up_missing);
  c_cut :
  cover property (up_cut);
  c_bad_end_taken :
  cover property (up_end_taken && !up_head_good_end);
  c_flush_close :
  cover property (close_push);
  c_flush_held :
  cover property (dp_flush && m_mon_tvalid && !m_mon_tready);
  c_idle_drop :
  cover property (idle_drop);
  c_drops_three :
  cover property (drop_count == 2'd3);
  c_discard :
  cover property (up_discard);
  c_up_full :
  cover property (s_chain_tvalid && up_full);
  c_local_full :
  cover property (local_valid && local_full);
  c_interleave :
  cover property (out_local ##1 out_up);
  c_pair_both :
  cover property (out_push_two && out_up ##1 out_push_two && out_local);

endmodule

bind tak_chain tak_chain_chk #(
    .LOCAL_DEPTH(LOCAL_DEPTH),
    .UP_DEPTH   (UP_DEPTH)
) u_chk (.*);
