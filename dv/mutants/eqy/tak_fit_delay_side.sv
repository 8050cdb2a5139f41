// The four delay lines of the fitter with a 2-bit word, pointers and RAM words brought out
module tak_fit_delay_side (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 3:0] in_valid,
    input  wire [ 7:0] in_data,
    output wire [ 7:0] out_data,
    output wire [ 4:0] side_ptr,
    output wire [63:0] side_mem,
    output wire [ 3:0] column_ptr,
    output wire [31:0] column_mem,
    output wire [ 3:0] late_ptr,
    output wire [31:0] late_mem,
    output wire [ 3:0] acc_ptr,
    output wire [31:0] acc_mem
);

  tak_fit_delay #(
      .WIDTH (2),
      .DELAY (21),
      .ADDR_W(5)
  ) u_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid[0]),
      .in_data (in_data[1:0]),
      .out_data(out_data[1:0])
  );

  tak_fit_delay #(
      .WIDTH (2),
      .DELAY (13),
      .ADDR_W(4)
  ) u_column (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid[1]),
      .in_data (in_data[3:2]),
      .out_data(out_data[3:2])
  );

  tak_fit_delay #(
      .WIDTH (2),
      .DELAY (16),
      .ADDR_W(4)
  ) u_late (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid[2]),
      .in_data (in_data[5:4]),
      .out_data(out_data[5:4])
  );

  tak_fit_delay #(
      .WIDTH (2),
      .DELAY (11),
      .ADDR_W(4)
  ) u_acc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid[3]),
      .in_data (in_data[7:6]),
      .out_data(out_data[7:6])
  );

  assign side_ptr   = u_side.ptr_reg;
  assign column_ptr = u_column.ptr_reg;
  assign late_ptr   = u_late.ptr_reg;
  assign acc_ptr    = u_acc.ptr_reg;

  genvar s;
  generate
    for (s = 0; s < 32; s = s + 1) begin : g_side
      assign side_mem[2*s+:2] = u_side.u_ram.g_flops.u_model.mem_reg[s];
    end
    for (s = 0; s < 16; s = s + 1) begin : g_short
      assign column_mem[2*s+:2] = u_column.u_ram.g_flops.u_model.mem_reg[s];
      assign late_mem[2*s+:2]   = u_late.u_ram.g_flops.u_model.mem_reg[s];
      assign acc_mem[2*s+:2]    = u_acc.u_ram.g_flops.u_model.mem_reg[s];
    end
  endgenerate

endmodule
