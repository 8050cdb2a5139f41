// Assertions of the fitter front end, bound into tak_fit_prod
`include "tak_defs.vh"

module tak_fit_prod_chk (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          dp_flush,
    input logic                                          ch_take,
    input logic                                          ch_first,
    input logic                                          next_beat_reg,
    input logic                                          cst_wr_en,
    input logic                                          cst_read,
    input logic                                          store_write,
    input logic                                          fill_buffer_reg,
    input logic [                                   1:0] full_reg,
    input logic                                          road_done,
    input logic                                          f3_valid_reg,
    input logic [`TAK_LAYERS*`TAK_ROWS*`TAK_COORD_W-1:0] f3_coord_reg,
    input logic                                          f4_valid_reg,
    input logic                                          advance
);

  localparam XW = `TAK_COORD_W;

  // A road has at most two beats of eight hits
  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n || dp_flush)
    ch_take && !ch_first |-> next_beat_reg);

  // Constant RAMs see a read or a write, never both
  a_cst_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cst_wr_en && cst_read));

  // Products go only into a free buffer, and a waiting beat stalls the front end
  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> !full_reg[fill_buffer_reg]);
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    f4_valid_reg && full_reg[fill_buffer_reg] |-> !advance);
  a_release_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) road_done |-> |full_reg);

  // The row copies of a hit coordinate load together, so they agree once a beat has reached f3
  for (genvar k = 0; k < `TAK_LAYERS; k++) begin : g_hit
    for (genvar r = 1; r < `TAK_ROWS; r++) begin : g_row
      a_coord_copy :
      assert property (@(posedge clk) disable iff (!rst_n) f3_valid_reg |->
          f3_coord_reg[(`TAK_ROWS*k+r)*XW+:XW] == f3_coord_reg[`TAK_ROWS*k*XW+:XW]);
    end
  end

endmodule

bind tak_fit_prod tak_fit_prod_chk u_chk (.*);
