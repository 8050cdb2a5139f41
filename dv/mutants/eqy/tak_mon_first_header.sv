// tak_mon behind an input that offers only headers until a header has been taken after reset
`include "tak_defs.vh"

module tak_mon_first_header (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_flush_next,
    output wire                        idle,
    input  wire                        rm_valid,
    output wire                        rm_ready,
    input  wire [     `TAK_KIND_W-1:0] rm_kind,
    input  wire [`TAK_ROAD_ITEM_W-1:0] rm_data,
    output wire                        local_valid,
    input  wire                        local_ready,
    output wire [                31:0] local_data,
    output wire                        local_up,
    output wire                        mon_en_known
);

  reg header_seen_reg;

  wire [`TAK_KIND_W-1:0] kind = header_seen_reg ? rm_kind : `TAK_K_HDR;

  always @(posedge clk) begin
    if (!rst_n) begin
      header_seen_reg <= 1'b0;
    end else if (rm_valid && rm_ready) begin
      header_seen_reg <= 1'b1;
    end
  end

  tak_mon u_mon (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush_next(dp_flush_next),
      .idle       (idle),
      .rm_valid   (rm_valid),
      .rm_ready   (rm_ready),
      .rm_kind    (kind),
      .rm_data    (rm_data),
      .local_valid(local_valid),
      .local_ready(local_ready),
      .local_data (local_data),
      .local_up   (local_up)
  );

  // Lemma for the induction, matched by name in both copies
  assign mon_en_known = header_seen_reg && u_mon.mon_en_reg;

endmodule
