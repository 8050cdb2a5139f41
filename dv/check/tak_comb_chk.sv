// Assertions of tak_comb
`include "tak_defs.vh"

module tak_comb_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         dp_flush_reg,
    input logic         rc_valid,
    input logic         rc_ready,
    input logic [  1:0] rc_kind,
    input logic [163:0] rc_data,
    input logic         ch_valid,
    input logic         ch_ready,
    input logic         ch_first,
    input logic         ch_last,
    input logic [ 38:0] ch_road,
    input logic [  7:0] ch_hit_valid,
    input logic [151:0] ch_hit,
    input logic         cc_valid,
    input logic         cc_ready,
    input logic [  1:0] cc_kind,
    input logic [210:0] cc_data,
    input logic [  1:0] page_release,
    input logic         send_info,
    input logic         info_space,
    input logic         send_frame,
    input logic         frame_space,
    input logic         chq_push,
    input logic         chq_space,
    input logic         ccq_push,
    input logic         ccq_space,
    input logic         info_ready,
    input logic [ 47:0] info_data,
    input logic [ 31:0] res_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush_reg);

  // Input and output handshakes hold until accepted
  a_rc_hold :
  assert property (rc_valid && !rc_ready |=> rc_valid && $stable(rc_kind) && $stable(rc_data));
  a_ch_hold :
  assert property (ch_valid && !ch_ready |=> ch_valid && $stable(
      {ch_first, ch_last, ch_road, ch_hit_valid, ch_hit}
  ));
  a_cc_hold :
  assert property (cc_valid && !cc_ready |=> cc_valid && $stable({cc_kind, cc_data}));

  // Queues are pushed only with room
  a_info_room :
  assert property (send_info |-> info_space);
  a_frame_room :
  assert property (send_frame |-> frame_space);
  a_chq_room :
  assert property (chq_push |-> chq_space);
  a_ccq_room :
  assert property (ccq_push |-> ccq_space);

  // Hit lanes packed from lane 0, combination 1 only with combination 0
  a_ch_packed :
  assert property (ch_valid |-> ch_hit_valid[0] && ((ch_hit_valid & (ch_hit_valid + 8'd1)) == 8'd0));
  a_ch_count :
  assert property (ch_valid && ch_first |-> ch_road[38:34] != 5'd0 && ch_road[38:34] <= 5'd16);
  a_cc_pair :
  assert property (cc_valid && cc_kind == `TAK_K_DATA |-> cc_data[0] && (cc_data[2] || cc_data[1]));
  a_cc_kind :
  assert property (cc_valid |-> cc_kind != 2'd3);
  a_release_one :
  assert property (page_release != 2'b11);

  // Every fired layer of a road finds at least one of its hits, as the bank saw it
  genvar l;
  generate
    for (l = 0; l < 8; l++) begin : g_layer
      a_fired_has_hit :
      assert property (info_ready && info_data[1:0] == `TAK_K_DATA && info_data[22+l] |->
          res_count[4*l+:4] != 4'd0);
    end
  endgenerate

endmodule

bind tak_comb tak_comb_chk u_chk (.*);
