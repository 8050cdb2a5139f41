// Single-port RAM, registered read
module tak_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wr_data,
    output wire [WIDTH-1:0]  rd_data
);

  tak_ram_1p_model #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_model (
      .clk    (clk),
      .en     (en),
      .wr     (wr),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

endmodule
