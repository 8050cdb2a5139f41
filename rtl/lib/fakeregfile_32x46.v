// Behavioral model of the ASAP7 fakeregfile_32x46 macro
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  tak_macro_model #(
      .WIDTH (46),
      .DEPTH (32),
      .ADDR_W(5)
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
