// Behavioral model of the ASAP7 fakeram7_2048x39 macro
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  reg [38:0] mem_reg[0:2047];
  reg [38:0] rd_out_reg;

  // The output holds on a write and while ce_in is low
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
