// Fitter credits against the items between CC and FD: every item holds one credit from
// its entry to its pop, and the track FIFO never holds more than it has places for
`include "tak_defs.vh"

module tak_fit_credit_chk #(
    parameter int CREDITS = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      dp_flush,
    input logic                      cc_valid,
    input logic                      cc_ready,
    input logic [   `TAK_KIND_W-1:0] cc_kind,
    input logic [               1:0] cc_comb_valid,
    input logic [               1:0] fd_valid,
    input logic [               1:0] fd_ready,
    input logic [               6:0] credit_reg,
    input logic [               6:0] fifo_count,
    input logic [               1:0] fifo_write
);

  logic [7:0] flight_reg;
  logic [1:0] entering;
  logic [1:0] leaving;

  // One item per framing beat, one per flagged combination of a data beat
  always_comb begin
    entering = '0;
    if (cc_valid && cc_ready) begin
      if (cc_kind != `TAK_K_DATA) entering = 2'b01;
      else entering = {cc_comb_valid[1] && cc_comb_valid[0], cc_comb_valid[0]};
    end
    leaving = fd_valid & fd_ready & {fd_ready[0], 1'b1};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) flight_reg <= '0;
    else flight_reg <= flight_reg + 8'(entering[0]) + 8'(entering[1]) - 8'(leaving[0]) - 8'(leaving[1]);
  end

  wire [7:0] written = 8'(fifo_write[0]) + 8'(fifo_write[1]);
  wire [7:0] popped = 8'(leaving[0]) + 8'(leaving[1]);

  wire credit_held = 8'(credit_reg) + flight_reg == 8'(CREDITS);
  wire flight_bound = flight_reg <= 8'(CREDITS);
  wire fifo_within = 8'(fifo_count) <= flight_reg;
  wire fifo_room = 8'(fifo_count) + written <= 8'(CREDITS) + popped;
  wire ready_funded = !cc_ready || 8'(credit_reg) >= 8'(cc_comb_valid[0] || cc_kind != `TAK_K_DATA)
      + 8'(cc_comb_valid[1] && cc_comb_valid[0] && cc_kind == `TAK_K_DATA);

  // verilog_format: off
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      assert (credit_held);
      assert (flight_bound);
      assert (fifo_within);
      assert (fifo_room);
      assert (ready_funded);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  a_credit_held : assert property (credit_held);
  a_flight_bound : assert property (flight_bound);
  a_fifo_within : assert property (fifo_within);
  a_fifo_room : assert property (fifo_room);
  a_ready_funded : assert property (ready_funded);
`endif
// verilog_format: on

endmodule
