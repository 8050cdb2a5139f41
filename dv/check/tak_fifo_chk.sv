// Library FIFO against a counting model with one tracked word
module tak_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count,
    // Picks the word pushed in this cycle as the tracked one
    input logic               pick
);

  localparam int HELD_W = COUNT_W + 1;

  logic              push;
  logic              pop;
  logic [HELD_W-1:0] held_reg;
  logic              tracking_reg;
  logic [ WIDTH-1:0] tracked_reg;
  logic [HELD_W-1:0] ahead_reg;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Words held: pushes less pops since reset or clear
  always_ff @(posedge clk) begin
    if (!rst_n || clear) held_reg <= '0;
    else held_reg <= held_reg + HELD_W'(push) - HELD_W'(pop);
  end

  // Tracked word and the number of words ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      if (pop && ahead_reg == '0) tracking_reg <= 1'b0;
      else if (pop) ahead_reg <= ahead_reg - 1'b1;
    end else if (push && pick) begin
      tracking_reg <= 1'b1;
      tracked_reg  <= s_data;
      ahead_reg    <= held_reg - HELD_W'(pop);
    end
  end

  // Reset or clear in the cycle before
  logic cleared_reg;
  always_ff @(posedge clk) cleared_reg <= !rst_n || clear;

  wire count_right = (HELD_W'(count) == held_reg) && (held_reg <= HELD_W'(DEPTH));
  wire ready_right = s_ready == (held_reg < HELD_W'(DEPTH));
  wire valid_right = m_valid == (held_reg != '0);
  wire order_right = !(tracking_reg && pop && ahead_reg == '0) || (m_data == tracked_reg);
  wire tracked_held = !tracking_reg || (ahead_reg < held_reg);

  // verilog_format: off
`ifdef FORMAL
  initial cleared_reg = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      assert (count_right);
      assert (ready_right);
      assert (valid_right);
      assert (order_right);
      assert (tracked_held);
    end
    if (cleared_reg) assert (!m_valid && count == '0);
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  a_count : assert property (count_right);
  a_ready : assert property (ready_right);
  a_valid : assert property (valid_right);
  a_order : assert property (order_right);
  a_tracked_held : assert property (tracked_held);
  // Without cleared_reg, which starts random in simulation
  a_cleared : assert property (@(posedge clk) disable iff (1'b0)
      !rst_n || clear |=> !m_valid && count == '0);
`endif
// verilog_format: on

endmodule
