// One hit place of the fitter's product front end
//
// The hit's layer picks its column of eight constants out of the road's coefficient block, and
// the coordinate is copied once per row. In f4 each row forms two 9 x 16 partial products of the
// constant's halves, and their sum is the exact 34-bit product that the store takes.
`include "tak_defs.vh"

module tak_fit_prod_hit (
    input  wire                                             clk,
    input  wire                                             advance,
    input  wire [   `TAK_ROWS*`TAK_LAYERS*`TAK_CONST_W-1:0] coefficients,
    input  wire [                        `TAK_CH_HIT_W-1:0] hit,
    output wire [`TAK_ROWS*(`TAK_CONST_W+`TAK_COORD_W)-1:0] products
);

  localparam LAYERS = `TAK_LAYERS;
  localparam ROWS = `TAK_ROWS;
  localparam CW = `TAK_CONST_W;
  localparam XW = `TAK_COORD_W;
  localparam PW = CW + XW;
  localparam HALF_W = 9;
  localparam PART_W = HALF_W + XW;

  genvar r;

  reg  [    ROWS*CW-1:0] f3_column_reg;
  reg  [    ROWS*XW-1:0] f3_coord_reg;
  reg  [ROWS*PART_W-1:0] f4_low_reg;
  reg  [ROWS*PART_W-1:0] f4_high_reg;

  wire [           31:0] layer = {{(32 - `TAK_LAYER_W) {1'b0}}, hit[XW+:`TAK_LAYER_W]};

  // f3: column of the hit's layer
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_column
      always @(posedge clk) begin
        if (advance) begin
          f3_column_reg[r*CW+:CW] <= coefficients[CW*(LAYERS*r+layer)+:CW];
        end
      end

      // Row copy of the coordinate. A single register per hit drove sixteen multipliers through
      // a long buffer chain, and keep stops Yosys from merging the copies back.
      (* keep *)
      always @(posedge clk) begin
        if (advance) begin
          f3_coord_reg[r*XW+:XW] <= hit[XW-1:0];
        end
      end
    end
  endgenerate

  // f4: partial products, constant split into a signed high and an unsigned low half
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_mult
      wire [XW-1:0] coord = f3_coord_reg[r*XW+:XW];
      wire signed [PART_W-1:0] coord_ext = {{(PART_W - XW) {coord[XW-1]}}, coord};
      wire [CW-1:0] coefficient = f3_column_reg[r*CW+:CW];
      wire signed [PART_W-1:0] low_ext = {{(PART_W - HALF_W) {1'b0}}, coefficient[HALF_W-1:0]};
      wire signed [PART_W-1:0] high_ext = {
        {(PART_W - CW + HALF_W) {coefficient[CW-1]}}, coefficient[CW-1:HALF_W]
      };
      wire signed [PART_W-1:0] low_part = low_ext * coord_ext;
      wire signed [PART_W-1:0] high_part = high_ext * coord_ext;
      always @(posedge clk) begin
        if (advance) begin
          f4_low_reg[r*PART_W+:PART_W]  <= low_part;
          f4_high_reg[r*PART_W+:PART_W] <= high_part;
        end
      end
    end
  endgenerate

  // Exact products of the f4 beat
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_sum
      wire [PART_W-1:0] low_part = f4_low_reg[r*PART_W+:PART_W];
      wire [PART_W-1:0] high_part = f4_high_reg[r*PART_W+:PART_W];
      assign products[r*PW+:PW] = {high_part, {HALF_W{1'b0}}}
                                + {{HALF_W{low_part[PART_W-1]}}, low_part};
    end
  endgenerate

endmodule
