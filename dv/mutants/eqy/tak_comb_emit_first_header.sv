// tak_comb_emit behind a CC queue that offers only headers until a header has been sent
`include "tak_defs.vh"

module tak_comb_emit_first_header (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 clear,
    input  wire                                 chq_valid,
    output wire                                 chq_pop,
    input  wire [          `TAK_COMB_CHQ_W-1:0] chq_entry,
    input  wire                                 ccq_valid,
    output wire                                 ccq_pop,
    input  wire [          `TAK_COMB_CCQ_W-1:0] ccq_entry,
    input  wire                                 frame_valid,
    output wire                                 frame_pop,
    input  wire [              `TAK_INFO_W-1:0] frame_data,
    output wire                                 ch_valid,
    input  wire                                 ch_ready,
    output wire                                 ch_first,
    output wire                                 ch_last,
    output wire [           `TAK_CH_ROAD_W-1:0] ch_road,
    output wire [              `TAK_LAYERS-1:0] ch_hit_valid,
    output wire [`TAK_LAYERS*`TAK_CH_HIT_W-1:0] ch_hit,
    output wire                                 cc_valid,
    input  wire                                 cc_ready,
    output wire [              `TAK_KIND_W-1:0] cc_kind,
    output wire [           `TAK_CC_DATA_W-1:0] cc_data,
    output wire [                          1:0] page_release,
    output wire                                 idle,
    output wire                                 page_known
);

  reg header_seen_reg;

  // The kind is the top field of a CC queue entry
  wire [`TAK_COMB_CCQ_W-1:0] head_entry = header_seen_reg ? ccq_entry :
      {`TAK_K_HDR, ccq_entry[`TAK_COMB_CCQ_W-`TAK_KIND_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      header_seen_reg <= 1'b0;
    end else if (ccq_pop) begin
      header_seen_reg <= 1'b1;
    end
  end

  tak_comb_emit u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .chq_valid   (chq_valid),
      .chq_pop     (chq_pop),
      .chq_entry   (chq_entry),
      .ccq_valid   (ccq_valid),
      .ccq_pop     (ccq_pop),
      .ccq_entry   (head_entry),
      .frame_valid (frame_valid),
      .frame_pop   (frame_pop),
      .frame_data  (frame_data),
      .ch_valid    (ch_valid),
      .ch_ready    (ch_ready),
      .ch_first    (ch_first),
      .ch_last     (ch_last),
      .ch_road     (ch_road),
      .ch_hit_valid(ch_hit_valid),
      .ch_hit      (ch_hit),
      .cc_valid    (cc_valid),
      .cc_ready    (cc_ready),
      .cc_kind     (cc_kind),
      .cc_data     (cc_data),
      .page_release(page_release),
      .idle        (idle)
  );

  // Lemma for the induction, matched by name in both copies
  assign page_known = (header_seen_reg || u_emit.cc_valid_reg) && u_emit.page_reg;

endmodule
