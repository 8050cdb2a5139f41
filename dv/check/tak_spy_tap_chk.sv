// Spy tap checker
module tak_spy_tap_chk #(
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter EVENTS = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     restart,
    input logic                     record,
    input logic                     read,
    input logic                     hold,
    input logic                     begin_event,
    input logic [       ADDR_W-1:0] pos_reg,
    input logic                     wrapped_reg,
    input logic [       EVENTS-1:0] event_valid_reg,
    input logic [       EVENTS-1:0] event_lapped_reg,
    input logic [EVENTS*ADDR_W-1:0] event_start_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_port_share :
  assert property (!(record && read));
  a_read_held :
  assert property (read |-> hold);
  a_write_free :
  assert property (record |-> !hold);

  // Kept events fill from entry 0 and only kept events lap
  a_events_packed :
  assert property ((event_valid_reg & (event_valid_reg + 1'b1)) == '0);
  a_lapped_kept :
  assert property ((event_lapped_reg & ~event_valid_reg) == '0);

  // One position per recorded word, wrapping at the depth
  a_advance :
  assert property (record && !restart |=> pos_reg == (($past(
      pos_reg
  ) == DEPTH - 1) ? '0 : $past(
      pos_reg
  ) + 1'b1));
  a_still :
  assert property (!record && !restart |=> $stable(pos_reg) && $stable(event_valid_reg));
  a_wrapped :
  assert property (record && !restart && pos_reg == DEPTH - 1 |=> wrapped_reg);
  a_new_event :
  assert property (begin_event && !restart |=> event_valid_reg[0] &&
                   event_start_reg[ADDR_W-1:0] == $past(
      pos_reg
  ) && !event_lapped_reg[0]);
  a_restart :
  assert property (restart |=> pos_reg == '0 && !wrapped_reg && event_valid_reg == '0);

endmodule

bind tak_spy_tap tak_spy_tap_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .EVENTS(EVENTS)
) u_chk (.*);
