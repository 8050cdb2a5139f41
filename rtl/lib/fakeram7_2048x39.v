// Behavioral model of the ASAP7 fakeram7_2048x39 macro
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  // The output holds on a write and while ce_in is low
  tak_macro_model #(
      .WIDTH (39),
      .DEPTH (2048),
      .ADDR_W(11)
  ) u_core (
      .wr_clk (clk),
      .wr_en  (ce_in && we_in),
      .wr_addr(addr_in),
      .wr_data(wd_in),
      .wr_mask({39{1'b1}}),
      .rd_clk (clk),
      .rd_en  (ce_in && !we_in),
      .rd_addr(addr_in),
      .rd_data(rd_out)
  );

endmodule
