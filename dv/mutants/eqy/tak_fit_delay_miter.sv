// Miter of the fitter's delay lines against a copy with the pointer mutant
module tak_fit_delay_miter (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] in_valid,
    input wire [7:0] in_data
);

  wire [ 7:0] gold_out;
  wire [ 4:0] gold_side_ptr;
  wire [63:0] gold_side_mem;
  wire [ 3:0] gold_column_ptr;
  wire [31:0] gold_column_mem;
  wire [ 3:0] gold_late_ptr;
  wire [31:0] gold_late_mem;
  wire [ 3:0] gold_acc_ptr;
  wire [31:0] gold_acc_mem;

  wire [ 7:0] gate_out;
  wire [ 4:0] gate_side_ptr;
  wire [63:0] gate_side_mem;
  wire [ 3:0] gate_column_ptr;
  wire [31:0] gate_column_mem;
  wire [ 3:0] gate_late_ptr;
  wire [31:0] gate_late_mem;
  wire [ 3:0] gate_acc_ptr;
  wire [31:0] gate_acc_mem;

  gold_side u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .out_data  (gold_out),
      .side_ptr  (gold_side_ptr),
      .side_mem  (gold_side_mem),
      .column_ptr(gold_column_ptr),
      .column_mem(gold_column_mem),
      .late_ptr  (gold_late_ptr),
      .late_mem  (gold_late_mem),
      .acc_ptr   (gold_acc_ptr),
      .acc_mem   (gold_acc_mem)
  );

  gate_side u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .out_data  (gate_out),
      .side_ptr  (gate_side_ptr),
      .side_mem  (gate_side_mem),
      .column_ptr(gate_column_ptr),
      .column_mem(gate_column_mem),
      .late_ptr  (gate_late_ptr),
      .late_mem  (gate_late_mem),
      .acc_ptr   (gate_acc_ptr),
      .acc_mem   (gate_acc_mem)
  );

  // Slot s of the mutant pairs with slot s + 1 of the product. The pairing maps every power-up
  // state of one copy to exactly one of the other, so the first cycle may assume it without
  // losing a state of either.
  wire paired = (gold_side_ptr == gate_side_ptr + 5'd1) &&
      (gate_side_mem == {gold_side_mem[1:0], gold_side_mem[63:2]}) &&
      (gold_column_ptr == gate_column_ptr + 4'd1) &&
      (gate_column_mem == {gold_column_mem[1:0], gold_column_mem[31:2]}) &&
      (gold_late_ptr == gate_late_ptr + 4'd1) &&
      (gate_late_mem == {gold_late_mem[1:0], gold_late_mem[31:2]}) &&
      (gold_acc_ptr == gate_acc_ptr + 4'd1) &&
      (gate_acc_mem == {gold_acc_mem[1:0], gold_acc_mem[31:2]});

  reg first_reg = 1'b1;
  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @* begin
    if (first_reg) begin
      assume (paired && gold_out == gate_out);
    end
    assert (paired);
    assert (gold_out == gate_out);
  end

endmodule
