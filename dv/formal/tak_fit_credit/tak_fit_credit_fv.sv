// Fitter credit harness. The product front end, the combination slots and the delay lines
// are cut points, so road_ready and every data word are free.
`include "tak_defs.vh"

module tak_fit_credit_fv (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 dp_flush_next,
    input wire                                 ch_valid,
    input wire                                 ch_first,
    input wire                                 ch_last,
    input wire [           `TAK_CH_ROAD_W-1:0] ch_road,
    input wire [              `TAK_LAYERS-1:0] ch_hit_valid,
    input wire [`TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    input wire                                 cc_valid,
    input wire [              `TAK_KIND_W-1:0] cc_kind,
    input wire [           `TAK_CC_DATA_W-1:0] cc_data,
    input wire                                 cst_wr_en,
    input wire [            `TAK_SECTOR_W-1:0] cst_wr_addr,
    input wire [                          4:0] cst_wr_word,
    input wire [                         63:0] cst_wr_data,
    input wire [                          1:0] fd_ready
);

  wire                        idle;
  wire                        ch_ready;
  wire                        cc_ready;
  wire [                 1:0] fd_valid;
  wire [   2*`TAK_KIND_W-1:0] fd_kind;
  wire [ 2*`TAK_TRACK_W-1:0] fd_data;

  tak_fit u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle         (idle),
      .ch_valid     (ch_valid),
      .ch_ready     (ch_ready),
      .ch_first     (ch_first),
      .ch_last      (ch_last),
      .ch_road      (ch_road),
      .ch_hit_valid (ch_hit_valid),
      .ch_hit       (ch_hit),
      .cc_valid     (cc_valid),
      .cc_ready     (cc_ready),
      .cc_kind      (cc_kind),
      .cc_data      (cc_data),
      .cst_wr_en    (cst_wr_en),
      .cst_wr_addr  (cst_wr_addr),
      .cst_wr_word  (cst_wr_word),
      .cst_wr_data  (cst_wr_data),
      .fd_valid     (fd_valid),
      .fd_ready     (fd_ready),
      .fd_kind      (fd_kind),
      .fd_data      (fd_data)
  );

  tak_fit_credit_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (u_fit.dp_flush_reg),
      .cc_valid     (cc_valid),
      .cc_ready     (cc_ready),
      .cc_kind      (cc_kind),
      .cc_comb_valid(cc_data[1:0]),
      .fd_valid     (fd_valid),
      .fd_ready     (fd_ready),
      .credit_reg   (u_fit.credit_reg),
      .fifo_count   (u_fit.fifo_count),
      .fifo_write   (u_fit.items_s23)
  );

  // Lemma for k-induction: the items in flight sit in the stage valids or in the FIFO
  integer s;
  reg [7:0] staged;
  always @* begin
    staged = 8'd0;
    for (s = 1; s <= 23; s = s + 1) begin
      staged = staged + u_fit.items_reg[s][0] + u_fit.items_reg[s][1];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !u_fit.dp_flush_reg) begin
      assert (u_chk.flight_reg == staged + u_fit.fifo_count);
      for (s = 1; s <= 23; s = s + 1) begin
        if (u_fit.items_reg[s][1]) assert (u_fit.items_reg[s][0]);
      end
    end
  end

  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(posedge clk) if (first_reg) assume (!rst_n);

endmodule
