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

  reg [63:0] mem_reg[0:127];
  reg [63:0] rdata_out_reg;

  // A read of the word written in the same cycle returns the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out_reg <= mem_reg[raddr_in];
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
