// Layer FIFO against a counting model with one tracked word
module tak_ingress_fifo_ref_chk #(
    parameter int FIFO_DEPTH = 512,
    parameter int COUNT_W    = 10,
    parameter int WORD_W     = 42
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              push,
    input logic [WORD_W-1:0] push_word,
    input logic              head_valid,
    input logic [WORD_W-1:0] head_word,
    input logic              pop,
    input logic              empty,
    // Picks the word pushed in this cycle as the tracked one
    input logic              pick
);

  localparam int HELD_W = COUNT_W + 1;

  logic [HELD_W-1:0] held_reg;
  logic              tracking_reg;
  logic [WORD_W-1:0] tracked_reg;
  logic [HELD_W-1:0] ahead_reg;
  logic [       1:0] wait_reg;
  logic              cleared_reg;

  wire               taken = pop && head_valid;

  // Words held: pushes less pops since reset or clear
  always_ff @(posedge clk) begin
    if (!rst_n || clear) held_reg <= '0;
    else held_reg <= held_reg + HELD_W'(push) - HELD_W'(taken);
  end

  // Tracked word and the number of words ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (taken && ahead_reg == '0) tracking_reg <= 1'b0;
      else if (taken) ahead_reg <= ahead_reg - 1'b1;
    end else if (push && pick) begin
      tracking_reg <= 1'b1;
      tracked_reg  <= push_word;
      ahead_reg    <= held_reg - HELD_W'(taken);
    end
  end

  // Cycles in a row with words held and no head
  always_ff @(posedge clk) begin
    if (!rst_n || clear) wait_reg <= '0;
    else if (held_reg != '0 && !head_valid) wait_reg <= (wait_reg == 2'd3) ? wait_reg : wait_reg + 1'b1;
    else wait_reg <= '0;
  end

  always_ff @(posedge clk) cleared_reg <= !rst_n || clear;

  wire held_bound = held_reg <= HELD_W'(FIFO_DEPTH);
  wire head_held = !head_valid || (held_reg != '0);
  wire empty_right = empty == (held_reg == '0);
  wire order_right = !(tracking_reg && taken && ahead_reg == '0) || (head_word == tracked_reg);
  wire tracked_held = !tracking_reg || (ahead_reg < held_reg);
  wire head_prompt = wait_reg <= 2'd2;

  // verilog_format: off
`ifdef FORMAL
  initial cleared_reg = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      assert (held_bound);
      assert (head_held);
      assert (empty_right);
      assert (order_right);
      assert (tracked_held);
      assert (head_prompt);
    end
    if (cleared_reg) assert (empty && !head_valid);
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_held_bound : assert property (held_bound);
  a_head_held : assert property (head_held);
  a_empty : assert property (empty_right);
  a_order : assert property (order_right);
  a_tracked_held : assert property (tracked_held);
  a_head_prompt : assert property (head_prompt);
  // Without cleared_reg, which starts random in simulation
  a_cleared : assert property (@(posedge clk) disable iff (1'b0)
      !rst_n || clear |=> empty && !head_valid);
`endif
// verilog_format: on

endmodule
