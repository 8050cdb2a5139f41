// Assertions on a bank's candidate queue
`include "tak_defs.vh"

module tak_bank_slice_chk #(
    parameter int GROUPS = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dp_flush,
    input logic              head_take,
    input logic              head_valid_reg,
    input logic              tail_valid_reg,
    input logic [GROUPS-1:0] group_valid,
    input logic [GROUPS-1:0] group_take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  // Queue filled in order and taken only at a valid head
  a_tail_after_head :
  assert property (tail_valid_reg |-> head_valid_reg);
  a_take_valid :
  assert property (head_take |-> head_valid_reg);

  // The head never runs dry while the bank still holds a road, which keeps tak_penc in order
  a_head_kept :
  assert property ((|group_valid) || tail_valid_reg |=> head_valid_reg);

  // One leaf taken at a time, and only one with a candidate
  a_group_take_one :
  assert property ($onehot0(group_take));
  a_group_take_valid :
  assert property ((group_take & ~group_valid) == '0);

endmodule

bind tak_bank_slice tak_bank_slice_chk #(.GROUPS(GROUPS)) u_chk (.*);
