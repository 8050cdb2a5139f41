// Leaf encoder of one group in the environment of its patterns: between loads the fired set
// and the bitmaps hold, and a take kills the candidate, so its avail bit falls a cycle later.
// Only a valid candidate is taken.
`include "tak_defs.vh"

module tak_bank_leaf_fv #(
    parameter WIDTH   = 16,
    parameter INDEX_W = 4
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           clear,
    input wire                           load,
    input wire                           take,
    input wire [              WIDTH-1:0] fired,
    input wire [WIDTH*`TAK_BITMAP_W-1:0] bitmaps
);

  wire                     cand_valid;
  wire [      INDEX_W-1:0] cand_index;
  wire [`TAK_BITMAP_W-1:0] cand_bitmap;
  wire [        WIDTH-1:0] cand_onehot;

  // Kill flops of the group's patterns
  reg  [        WIDTH-1:0] killed_reg;
  reg  [        WIDTH-1:0] fired_reg;
  reg  [WIDTH*`TAK_BITMAP_W-1:0] bitmaps_reg;
  reg                      first_reg = 1'b1;
  wire [        WIDTH-1:0] avail = fired_reg & ~killed_reg;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (load) killed_reg <= {WIDTH{1'b0}};
    else if (take) killed_reg <= killed_reg | cand_onehot;
    if (load) begin
      fired_reg   <= fired;
      bitmaps_reg <= bitmaps;
    end
  end

  tak_bank_leaf #(
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W)
  ) u_leaf (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .load       (load),
      .take       (take),
      .avail      (load ? fired : avail),
      .bitmaps    (load ? bitmaps : bitmaps_reg),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .cand_onehot(cand_onehot)
  );

  tak_bank_leaf_ref_chk #(
      .WIDTH  (WIDTH),
      .INDEX_W(INDEX_W)
  ) u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .load       (load),
      .take       (take),
      .avail      (load ? fired : avail),
      .bitmaps    (load ? bitmaps : bitmaps_reg),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .cand_onehot(cand_onehot)
  );

  always @(posedge clk) begin
    if (first_reg) assume (!rst_n);
    if (take) assume (cand_valid && !load);
  end

endmodule
