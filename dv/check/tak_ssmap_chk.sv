// Superstrip map checker
`include "tak_defs.vh"

module tak_ssmap_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   dp_flush_reg,
    input logic                   ig_valid,
    input logic [`TAK_KIND_W-1:0] ig_kind,
    input logic [`TAK_LAYERS-1:0] ig_lane_valid,
    input logic                   mt_wr_en,
    input logic                   sm_valid,
    input logic [`TAK_KIND_W-1:0] sm_kind,
    input logic [`TAK_LAYERS-1:0] sm_lane_valid,
    input logic                   idle
);

  localparam LATENCY = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush_reg);

  // Table writes only while nothing is in flight
  a_write_idle :
  assert property (mt_wr_en |-> idle && !ig_valid);

  // Fixed latency, the kind travels unchanged
  a_latency :
  assert property (ig_valid |-> ##LATENCY sm_valid && sm_kind == $past(ig_kind, LATENCY));
  a_no_phantom :
  assert property (!ig_valid |-> ##LATENCY !sm_valid);

  // Lanes only on hit items, never more than came in
  a_lanes_data :
  assert property (sm_valid && sm_kind != `TAK_K_DATA |-> sm_lane_valid == '0);
  a_lanes_subset :
  assert property (ig_valid |-> ##LATENCY(sm_lane_valid & ~$past(ig_lane_valid, LATENCY)) == '0);
  a_ig_lanes :
  assert property (ig_valid && ig_kind != `TAK_K_DATA |-> ig_lane_valid == '0);

  // Idle exactly when no item is inside the pipeline
  logic [LATENCY-1:0] flight_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush_reg) flight_reg <= '0;
    else flight_reg <= {flight_reg[LATENCY-2:0], ig_valid};
  end
  a_idle_empty :
  assert property (idle == (flight_reg == '0));

  // Framing on the output
  logic open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush_reg) open_reg <= 1'b0;
    else if (sm_valid && sm_kind == `TAK_K_HDR) open_reg <= 1'b1;
    else if (sm_valid && sm_kind == `TAK_K_TRL) open_reg <= 1'b0;
  end
  a_frame_hdr :
  assert property (sm_valid && sm_kind == `TAK_K_HDR |-> !open_reg);
  a_frame_body :
  assert property (sm_valid && sm_kind != `TAK_K_HDR |-> open_reg);

endmodule

bind tak_ssmap tak_ssmap_chk u_chk (.*);
