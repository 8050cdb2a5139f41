// Behavioral model of the ASAP7 fakeram_256x64 macro
module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  // The output holds on a write and while ce_in is low
  tak_macro_model #(
      .WIDTH (64),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_core (
      .wr_clk (clk),
      .wr_en  (ce_in && we_in),
      .wr_addr(addr_in),
      .wr_data(wd_in),
      .wr_mask({64{1'b1}}),
      .rd_clk (clk),
      .rd_en  (ce_in && !we_in),
      .rd_addr(addr_in),
      .rd_data(rd_out)
  );

endmodule
