// Track FIFO against a shadow ring of every item written, bound into tak_fit_trkfifo
module tak_fit_trkfifo_chk #(
    parameter int WIDTH   = 258,
    parameter int DEPTH   = 64,
    parameter int PTR_W   = 6,
    parameter int COUNT_W = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear_reg,
    input logic [            1:0] wr_en,
    input logic [      WIDTH-1:0] wr_data0,
    input logic [      WIDTH-1:0] wr_data1,
    input logic [            1:0] rd_valid,
    input logic [            1:0] rd_ready,
    input logic [      WIDTH-1:0] rd_data0,
    input logic [      WIDTH-1:0] rd_data1,
    input logic [    COUNT_W-1:0] count,
    input logic [            1:0] bank_write,
    input logic [            1:0] bank_read,
    input logic [2*(PTR_W-1)-1:0] bank_wr_addr,
    input logic [2*(PTR_W-1)-1:0] bank_rd_addr
);

  localparam int HELD_W = COUNT_W + 1;
  localparam int BANK_AW = PTR_W - 1;

  logic [ WIDTH-1:0] shadow_reg  [DEPTH];
  logic [ PTR_W-1:0] tail_reg;
  logic [ PTR_W-1:0] head_reg;
  logic [HELD_W-1:0] held_reg;

  // Items in and out by the interface rules alone
  wire  [       1:0] written = {wr_en[1] && wr_en[0], wr_en[0]};
  wire  [       1:0] expect_valid = {held_reg > HELD_W'(1), held_reg != '0};
  wire  [       1:0] taken = expect_valid & rd_ready & {rd_ready[0], 1'b1};
  wire  [HELD_W-1:0] in_count = HELD_W'(written[0]) + HELD_W'(written[1]);
  wire  [HELD_W-1:0] out_count = HELD_W'(taken[0]) + HELD_W'(taken[1]);
  wire  [ PTR_W-1:0] tail_next = tail_reg + 1'b1;
  wire  [ PTR_W-1:0] head_next = head_reg + 1'b1;

  // Shadow ring
  always_ff @(posedge clk) begin
    if (written[0]) shadow_reg[tail_reg] <= wr_data0;
    if (written[1]) shadow_reg[tail_next] <= wr_data1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_reg) begin
      tail_reg <= '0;
      head_reg <= '0;
      held_reg <= '0;
    end else begin
      tail_reg <= tail_reg + PTR_W'(in_count);
      head_reg <= head_reg + PTR_W'(out_count);
      held_reg <= held_reg + in_count - out_count;
    end
  end

  wire write_pair = !wr_en[1] || wr_en[0];
  wire no_overflow = held_reg + in_count <= HELD_W'(DEPTH) + out_count;
  wire count_right = HELD_W'(count) == held_reg;
  wire valid_right = rd_valid == expect_valid;
  wire first_right = !expect_valid[0] || rd_data0 == shadow_reg[head_reg];
  wire second_right = !expect_valid[1] || rd_data1 == shadow_reg[head_next];

  // A bank word is never read in the cycle it is written, because the read would return the
  // old word
  wire bank_apart = !(bank_write[0] && bank_read[0]
      && bank_wr_addr[BANK_AW-1:0] == bank_rd_addr[BANK_AW-1:0])
      && !(bank_write[1] && bank_read[1]
      && bank_wr_addr[2*BANK_AW-1:BANK_AW] == bank_rd_addr[2*BANK_AW-1:BANK_AW]);

  // verilog_format: off
`ifdef FORMAL
  // Reset or clear in the cycle before
  reg cleared_reg = 1'b0;
  always @(posedge clk) cleared_reg <= !rst_n || clear_reg;

  always @(posedge clk) begin
    if (rst_n && !clear_reg) begin
      assert (write_pair);
      assert (no_overflow);
      assert (count_right);
      assert (valid_right);
      assert (first_right);
      assert (second_right);
      assert (bank_apart);
    end
    if (cleared_reg) assert (rd_valid == 2'b00 && count == '0);
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear_reg);

  a_write_pair : assert property (write_pair);
  a_no_overflow : assert property (no_overflow);
  a_count : assert property (count_right);
  a_no_underflow : assert property (valid_right);
  a_order_first : assert property (first_right);
  a_order_second : assert property (second_right);
  a_bank_apart : assert property (bank_apart);
  a_cleared : assert property (@(posedge clk) disable iff (1'b0)
      !rst_n || clear_reg |=> rd_valid == 2'b00 && count == '0);
`endif
// verilog_format: on

endmodule

`ifndef FORMAL
bind tak_fit_trkfifo tak_fit_trkfifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W)
) u_chk (.*);
`endif
