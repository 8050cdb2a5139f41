// Leaf priority encoder of one pattern group.
// The group's lowest fired and unkilled pattern is kept registered as the candidate.
// The candidate after it is formed every cycle with the current one masked out, so
// a take loads it directly and the group can be read at one road per cycle.
`include "tak_defs.vh"

module tak_bank_leaf #(
    parameter WIDTH   = 32,
    parameter INDEX_W = 5
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           clear,
    input  wire                           load,
    input  wire                           take,
    input  wire [              WIDTH-1:0] avail,
    input  wire [WIDTH*`TAK_BITMAP_W-1:0] bitmaps,
    output wire                           cand_valid,
    output wire [            INDEX_W-1:0] cand_index,
    output wire [      `TAK_BITMAP_W-1:0] cand_bitmap,
    output wire [              WIDTH-1:0] cand_onehot
);

  reg                         valid_reg;
  reg     [      INDEX_W-1:0] index_reg;
  reg     [`TAK_BITMAP_W-1:0] bitmap_reg;
  reg     [        WIDTH-1:0] onehot_reg;

  reg     [      INDEX_W-1:0] pick_index;
  reg     [`TAK_BITMAP_W-1:0] pick_bitmap;

  // Load starts from every fired pattern, a take from the ones after the candidate
  wire    [        WIDTH-1:0] pool = load ? avail : (avail & ~onehot_reg);
  wire    [        WIDTH-1:0] pick = pool & (~pool + {{(WIDTH - 1) {1'b0}}, 1'b1});

  integer                     i;
  always @* begin
    pick_index  = {INDEX_W{1'b0}};
    pick_bitmap = {`TAK_BITMAP_W{1'b0}};
    for (i = 0; i < WIDTH; i = i + 1) begin
      if (pick[i]) begin
        pick_index  = pick_index | i[INDEX_W-1:0];
        pick_bitmap = pick_bitmap | bitmaps[i*`TAK_BITMAP_W+:`TAK_BITMAP_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= 1'b0;
    end else if (load || take) begin
      valid_reg <= |pool;
    end
  end

  always @(posedge clk) begin
    if (load || take) begin
      index_reg  <= pick_index;
      bitmap_reg <= pick_bitmap;
      onehot_reg <= pick;
    end
  end

  assign cand_valid  = valid_reg;
  assign cand_index  = index_reg;
  assign cand_bitmap = bitmap_reg;
  assign cand_onehot = onehot_reg;

endmodule
