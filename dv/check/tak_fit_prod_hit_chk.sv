// Assertions of one hit place of the fitter front end, bound into tak_fit_prod_hit
`include "tak_defs.vh"

module tak_fit_prod_hit_chk (
    input logic                              clk,
    input logic                              advance,
    input logic [         `TAK_CH_HIT_W-1:0] hit,
    input logic [`TAK_ROWS*`TAK_COORD_W-1:0] f3_coord_reg
);

  localparam XW = `TAK_COORD_W;

  // Every row copy loads the coordinate of the same hit in the same cycle
  for (genvar r = 0; r < `TAK_ROWS; r++) begin : g_row
    a_coord_copy :
    assert property (@(posedge clk) advance |=> f3_coord_reg[r*XW+:XW] == $past(hit[XW-1:0]));
  end

endmodule

bind tak_fit_prod_hit tak_fit_prod_hit_chk u_chk (.*);
