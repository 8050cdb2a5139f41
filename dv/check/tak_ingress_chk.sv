// Ingress port and IG stream checker
`include "tak_defs.vh"

module tak_ingress_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush,
    input logic                   flush_busy,
    input logic [`TAK_LAYERS-1:0] s_hit_tvalid,
    input logic [`TAK_LAYERS-1:0] s_hit_tready,
    input logic                   pend_valid,
    input logic                   pend_taken,
    input logic [            3:0] idle_drops,
    input logic                   ig_valid,
    input logic [`TAK_KIND_W-1:0] ig_kind,
    input logic [`TAK_LAYERS-1:0] ig_lane_valid,
    input logic                   idle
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

endmodule

bind tak_ingress tak_ingress_chk u_chk (.*);
