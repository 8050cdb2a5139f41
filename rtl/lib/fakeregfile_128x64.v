// Behavioral model of the ASAP7 fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  tak_macro_model #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_core (
      .wr_clk (wclk),
      .wr_en  (wen_in),
      .wr_addr(waddr_in),
      .wr_data(wdata_in),
      .wr_mask(wmask_in),
      .rd_clk (rclk),
      .rd_en  (ren_in),
      .rd_addr(raddr_in),
      .rd_data(rdata_out)
  );

endmodule
