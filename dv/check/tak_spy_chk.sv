// Spy buffer checker
`include "tak_defs.vh"

module tak_spy_chk #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mon_valid,
    input logic [            31:0] mon_data,
    input logic                    mon_last,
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
    input logic [            10:0] tap_write,
    input logic [            15:0] tap_read,
    input logic [   16*ADDR_W-1:0] tap_next_pos,
    input logic [            15:0] tap_wrapped
);

  localparam READ_LATENCY = 2;
  localparam TAPS = 11;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [`TAK_FLAGS_W-1:0] trk_flags = trk_data[`TAK_EE_FLAGS];
  wire trk_end = trk_valid && trk_last && trk_data[`TAK_EE_TYPE] &&
      |(trk_flags[`TAK_EVENT_FLAGS-1:0] & freeze_mask[`TAK_EVENT_FLAGS-1:0]);
  wire mon_end = mon_valid && mon_last && mon_data[`TAK_MON_TYPE] == `TAK_MON_T_END &&
      |(mon_data[`TAK_ME_FAULTS] & freeze_mask[`TAK_F_CHAIN]);
  wire flagged_end = trk_end || mon_end;

  // A buffer is written only while recording and read only while frozen
  a_no_write_frozen :
  assert property (tap_write != '0 |-> !frozen_reg);
  a_no_read_recording :
  assert property (tap_read != '0 |-> frozen_reg && $past(frozen));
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
  assert property (rd_req && !$past(frozen) |-> ##READ_LATENCY rd_data == '0);

  // Port history, bit k is k + 1 cycles ago
  logic [ 3:0] flagged_hist;
  logic [ 3:0] release_hist;
  logic [31:0] tag_hist;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flagged_hist <= '0;
      release_hist <= '0;
    end else begin
      flagged_hist <= {flagged_hist[2:0], flagged_end};
      release_hist <= {release_hist[2:0], spy_release};
      tag_hist <= {tag_hist[23:0], trk_end ? trk_data[`TAK_EE_TAG] : mon_data[`TAK_ME_TAG]};
    end
  end

  // Freeze two cycles after a flagged end-event word without a release, shown two cycles later
  a_freeze_cause :
  assert property (frozen_reg && !$past(frozen_reg) |-> flagged_hist[1] && !release_hist[1]);
  a_freeze_shown :
  assert property (flagged_hist[3] && release_hist == '0 |-> frozen);
  a_freeze_shown_late :
  assert property (frozen && !$past(frozen) |-> flagged_hist[3]);

  // The failing tag comes from m_track when both ports freeze in one cycle
  a_fail_tag :
  assert property (frozen && !$past(frozen) |-> fail_tag == tag_hist[31:24]);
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
  c_freeze_mon :
  cover property (mon_end && !trk_end);
  c_freeze_both :
  cover property (mon_end && trk_end && trk_data[`TAK_EE_TAG] != mon_data[`TAK_ME_TAG]);
  c_release_race :
  cover property (spy_release && flagged_end && !frozen_reg);
  c_read_frozen :
  cover property (rd_valid && rd_data != '0);

endmodule

bind tak_spy tak_spy_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_chk (.*);
