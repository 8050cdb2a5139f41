// Spy buffer checker
`include "tak_defs.vh"

module tak_spy_chk #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trk_valid,
    input logic [`TAK_TRACK_W-1:0] trk_data,
    input logic                    trk_last,
    input logic [            31:0] freeze_mask,
    input logic                    spy_release,
    input logic                    rd_req,
    input logic                    rd_valid,
    input logic [            31:0] rd_data,
    input logic                    frozen,
    input logic [             7:0] fail_tag,
    input logic                    sel_overwritten,
    input logic                    sel_missing,
    input logic [            15:0] sel_fail_pos,
    input logic                    frozen_reg,
    input logic                    release_reg,
    input logic [             9:0] tap_write,
    input logic [            15:0] tap_read,
    input logic [   16*ADDR_W-1:0] tap_next_pos,
    input logic [            15:0] tap_wrapped
);

  localparam READ_LATENCY = 2;
  localparam TAPS = 10;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [`TAK_FLAGS_W-1:0] trk_flags = trk_data[`TAK_EE_FLAGS];
  wire flagged_end = trk_valid && trk_last && trk_data[`TAK_EE_TYPE] &&
      |(trk_flags[`TAK_EVENT_FLAGS-1:0] & freeze_mask[`TAK_EVENT_FLAGS-1:0]);

  // A buffer is written only while recording and read only while frozen
  a_no_write_frozen :
  assert property (tap_write != '0 |-> !frozen_reg);
  a_no_read_recording :
  assert property (tap_read != '0 |-> frozen_reg && frozen);
  a_frozen_view :
  assert property (frozen |-> frozen_reg);

  // Positions stay inside the buffer, and frozen buffers keep them
  for (genvar t = 0; t < 16; t++) begin : g_tap
    a_pos_range :
    assert property (tap_next_pos[t*ADDR_W+:ADDR_W] < DEPTH);
  end
  a_empty_selects :
  assert property (tap_next_pos[16*ADDR_W-1:TAPS*ADDR_W] == '0 && tap_wrapped[15:TAPS] == '0);
  a_frozen_still :
  assert property (frozen_reg && !release_reg |=> frozen_reg && $stable(
      tap_next_pos
  ) && $stable(
      tap_wrapped
  ));

  // Reads complete after a fixed latency, one for one
  a_read_latency :
  assert property (rd_req |-> ##READ_LATENCY rd_valid);
  a_read_cause :
  assert property (rd_valid |-> $past(rd_req, READ_LATENCY));
  a_read_zero :
  assert property (rd_req && !frozen |-> ##READ_LATENCY rd_data == '0);

  // Freeze only two cycles after an accepted flagged end-event word without a release
  a_freeze_cause :
  assert property (frozen_reg && !$past(
      frozen_reg
  ) |-> $past(
      flagged_end, 2
  ) && !$past(
      spy_release, 2
  ));
  a_freeze_taken :
  assert property (flagged_end && !spy_release |-> ##2 frozen_reg);

  // A release clears the view at once and the buffers one cycle later
  a_release_view :
  assert property (spy_release |=> !frozen && fail_tag == '0 && !sel_missing &&
                   !sel_overwritten && sel_fail_pos == '0);
  a_release_clears :
  assert property (release_reg |=> !frozen_reg && tap_next_pos == '0 && tap_wrapped == '0);
  a_release_race :
  assert property (spy_release && flagged_end |-> ##2 !frozen_reg);

  // Failing-event fields read 0 while recording
  a_quiet_status :
  assert property (!frozen |-> fail_tag == '0 && !sel_missing && !sel_overwritten &&
                   sel_fail_pos == '0);

  c_freeze :
  cover property (frozen_reg && !$past(frozen_reg));
  c_release_race :
  cover property (spy_release && flagged_end && !frozen_reg);
  c_read_frozen :
  cover property (rd_valid && rd_data != '0);

endmodule

bind tak_spy tak_spy_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_chk (.*);
