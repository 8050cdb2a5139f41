// Behavioral core of the ASAP7 RAM macro models: one write port with a bit mask and one read
// port. The read register holds while not read, and a read of the word written in the same
// cycle returns the old word.
module tak_macro_model #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input  wire              wr_clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  always @(posedge wr_clk) begin
    if (wr_en) begin
      mem_reg[wr_addr] <= (wr_data & wr_mask) | (mem_reg[wr_addr] & ~wr_mask);
    end
  end

  always @(posedge rd_clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_reg[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
