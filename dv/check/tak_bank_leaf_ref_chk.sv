// Leaf encoder against the set of fired patterns not yet taken since the last load
`include "tak_defs.vh"

module tak_bank_leaf_ref_chk #(
    parameter int WIDTH   = 32,
    parameter int INDEX_W = 5
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           load,
    input logic                           take,
    input logic [              WIDTH-1:0] avail,
    input logic [WIDTH*`TAK_BITMAP_W-1:0] bitmaps,
    input logic                           cand_valid,
    input logic [            INDEX_W-1:0] cand_index,
    input logic [      `TAK_BITMAP_W-1:0] cand_bitmap,
    input logic [              WIDTH-1:0] cand_onehot
);

  logic [WIDTH-1:0] left_reg;
  logic             loaded_reg;
  logic [WIDTH*`TAK_BITMAP_W-1:0] bitmaps_reg;

  // Patterns left to read: the fired set at the load, less every pattern taken since.
  // The bitmaps hold from one load to the next.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      loaded_reg <= 1'b0;
    end else if (load) begin
      loaded_reg  <= 1'b1;
      left_reg    <= avail;
      bitmaps_reg <= bitmaps;
    end else if (take) begin
      left_reg <= left_reg & ~cand_onehot;
    end
  end

  logic             any_left;
  logic [INDEX_W-1:0] lowest;
  always_comb begin
    any_left = |left_reg;
    lowest   = '0;
    for (int i = WIDTH - 1; i >= 0; i--) if (left_reg[i]) lowest = INDEX_W'(i);
  end

  wire valid_right = !loaded_reg || (cand_valid == any_left);
  wire head_right = !(loaded_reg && any_left) ||
      ((cand_index == lowest) && (cand_onehot == (WIDTH'(1) << lowest)) &&
       (cand_bitmap == bitmaps_reg[int'(lowest)*`TAK_BITMAP_W+:`TAK_BITMAP_W]));
  wire idle_right = loaded_reg || !cand_valid;

  // verilog_format: off
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      assert (valid_right);
      assert (head_right);
      assert (idle_right);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_valid : assert property (valid_right);
  a_head : assert property (head_right);
  a_idle : assert property (idle_right);
`endif
// verilog_format: on

endmodule
