// Behavioral model of the single-port RAM
module tak_ram_1p_model #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  // A write leaves the read register unchanged
  always @(posedge clk) begin
    if (en) begin
      if (wr) begin
        mem_reg[addr] <= wr_data;
      end else begin
        rd_data_reg <= mem_reg[addr];
      end
    end
  end

  assign rd_data = rd_data_reg;

endmodule
