// Monitor formatter checker
`include "tak_defs.vh"

module tak_mon_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_flush,
    input logic        rm_valid,
    input logic        rm_ready,
    input logic        local_valid,
    input logic        local_ready,
    input logic [31:0] local_data,
    input logic        local_up,
    input logic        idle
);

  default clocking cb @(posedge clk);
  endclocking

  wire [1:0] kind = local_data[`TAK_MON_TYPE];

  // A word waits for the merge, unless a flush drops it
  a_hold :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid && !local_ready |=> local_valid && $stable(
      {local_data, local_up}
  ));
  a_flush_drop :
  assert property (disable iff (!rst_n) dp_flush |=> !local_valid);

  // Even parity, defined kinds and only defined bits
  a_parity :
  assert property (disable iff (!rst_n) local_valid |-> ^local_data == 1'b0);
  a_type :
  assert property (disable iff (!rst_n) local_valid |-> kind != 2'd3);
  a_zero_bits :
  assert property (disable iff (!rst_n)
                   local_valid |-> local_data[28:26] == '0 &&
                   (kind != `TAK_MON_T_BITMAP || (local_data[28:21] == '0 && local_data[12:8] == '0)) &&
                   (kind != `TAK_MON_T_END || local_data[28:23] == '0));

  // No input taken in the flush cycle
  a_flush_input :
  assert property (disable iff (!rst_n) dp_flush |-> !rm_ready);

  // Each end-event word counts the road words of its event, saturating, and every word of an
  // event carries the same tag, chip ID and upstream bit. A flush or reset starts afresh.
  logic [12:0] roads_seen;
  logic [ 7:0] frame_tag;
  logic [ 3:0] frame_chip;
  logic        frame_up;
  logic        frame_open;
  logic        bitmap_due;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      roads_seen <= '0;
      frame_open <= 1'b0;
      bitmap_due <= 1'b0;
    end else if (local_valid && local_ready) begin
      if (kind == `TAK_MON_T_END) begin
        roads_seen <= '0;
        frame_open <= 1'b0;
        bitmap_due <= 1'b0;
      end else begin
        frame_open <= 1'b1;
        frame_tag  <= local_data[`TAK_MR_TAG];
        frame_up   <= local_up;
        if (kind == `TAK_MON_T_ROAD) begin
          roads_seen <= roads_seen + {12'd0, ~&roads_seen};
          frame_chip <= local_data[`TAK_MR_CHIP];
          bitmap_due <= local_data[`TAK_MR_BITMAP_FOLLOWS];
        end else begin
          bitmap_due <= 1'b0;
        end
      end
    end
  end

  a_end_count :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid && kind == `TAK_MON_T_END |-> local_data[`TAK_ME_ROADS] == roads_seen);
  a_end_tag :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid && kind == `TAK_MON_T_END && frame_open |->
                   local_data[`TAK_ME_TAG] == frame_tag && local_up == frame_up);
  a_word_tag :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid && kind != `TAK_MON_T_END && frame_open |->
                   local_data[`TAK_MR_TAG] == frame_tag && local_up == frame_up);
  a_road_chip :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid && kind == `TAK_MON_T_ROAD && frame_open |->
                   local_data[`TAK_MR_CHIP] == frame_chip);

  // A bitmap word follows exactly the road words that announce it
  a_bitmap_follows :
  assert property (disable iff (!rst_n || dp_flush)
                   local_valid |-> (kind == `TAK_MON_T_BITMAP) == bitmap_due);

  a_idle :
  assert property (disable iff (!rst_n) idle |-> !local_valid);

  c_flush_drop :
  cover property (dp_flush && local_valid && !local_ready);
  c_silent_end :
  cover property (local_valid && local_ready && kind == `TAK_MON_T_END && !frame_open);
  c_bitmap :
  cover property (local_valid && local_ready && kind == `TAK_MON_T_BITMAP);

endmodule

bind tak_mon tak_mon_chk u_chk (.*);
