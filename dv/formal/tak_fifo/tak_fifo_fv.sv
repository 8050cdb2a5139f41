// Library FIFO harness: free stimulus, reset in the first cycle
module tak_fifo_fv #(
    parameter int WIDTH   = 1,
    parameter int DEPTH   = 3,
    parameter int COUNT_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             pick
);

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  tak_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  tak_fifo_chk #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count),
      .pick   (pick)
  );

  // Lemmas on the FIFO's pointers and store, so that PDR converges at every depth
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  wire [PTR_W:0] wr_expect = ({1'b0, u_fifo.rd_ptr_reg} + (PTR_W + 1)'(count)) % DEPTH;
  wire [PTR_W:0] tracked_slot = ({1'b0, u_fifo.rd_ptr_reg} + (PTR_W + 1)'(u_chk.ahead_reg)) % DEPTH;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      assert (u_fifo.rd_ptr_reg < DEPTH && u_fifo.wr_ptr_reg < DEPTH);
      assert ({1'b0, u_fifo.wr_ptr_reg} == wr_expect);
      if (u_chk.tracking_reg) assert (u_fifo.mem_reg[tracked_slot[PTR_W-1:0]] == u_chk.tracked_reg);
    end
  end

  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(posedge clk) if (first_reg) assume (!rst_n);

endmodule
