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

  reg [45:0] mem_reg[0:31];
  reg [45:0] rdata_out_reg;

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
