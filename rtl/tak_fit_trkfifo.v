// Track FIFO of the fitter: two writes and two reads per cycle, in flops
module tak_fit_trkfifo #(
    parameter WIDTH   = 258,
    parameter DEPTH   = 64,
    parameter PTR_W   = 6,
    parameter COUNT_W = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire [        1:0] wr_en,
    input  wire [  WIDTH-1:0] wr_data0,
    input  wire [  WIDTH-1:0] wr_data1,
    output wire [        1:0] rd_valid,
    input  wire [        1:0] rd_ready,
    output wire [  WIDTH-1:0] rd_data0,
    output wire [  WIDTH-1:0] rd_data1,
    output wire [COUNT_W-1:0] count
);

  // Entry 1 of either side is used only together with entry 0, so the write and read
  // pointers advance by 0, 1 or 2 and slot 0 always lands first in order. DEPTH must be a
  // power of two. The writer is credit based and never writes into a full FIFO.
  reg  [  WIDTH-1:0] mem_reg                                         [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire [  PTR_W-1:0] wr_ptr_plus1 = wr_ptr_reg + 1'b1;
  wire [  PTR_W-1:0] rd_ptr_plus1 = rd_ptr_reg + 1'b1;

  wire [        1:0] push = {wr_en[1] & wr_en[0], wr_en[0]};
  wire [        1:0] pop = rd_valid & rd_ready & {rd_ready[0], 1'b1};
  wire [        1:0] push_count = {1'b0, push[0]} + {1'b0, push[1]};
  wire [        1:0] pop_count = {1'b0, pop[0]} + {1'b0, pop[1]};

  assign rd_valid[0] = (count_reg != {COUNT_W{1'b0}});
  assign rd_valid[1] = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign rd_data0    = mem_reg[rd_ptr_reg];
  assign rd_data1    = mem_reg[rd_ptr_plus1];
  assign count       = count_reg;

  // Storage
  always @(posedge clk) begin
    if (push[0]) begin
      mem_reg[wr_ptr_reg] <= wr_data0;
    end
    if (push[1]) begin
      mem_reg[wr_ptr_plus1] <= wr_data1;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, push_count};
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 2) {1'b0}}, pop_count};
      count_reg  <= count_reg + {{(COUNT_W - 2) {1'b0}}, push_count}
                              - {{(COUNT_W - 2) {1'b0}}, pop_count};
    end
  end

endmodule
