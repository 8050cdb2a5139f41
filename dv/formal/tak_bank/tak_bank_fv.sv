// Formal harness of bank and penc at 16 patterns: the ingress start gate and pattern
// writes only between events are assumed, and tak_bank_ref_chk checks every event.
`include "tak_defs.vh"

module tak_bank_fv (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             sm_valid,
    input wire [          `TAK_KIND_W-1:0] sm_kind,
    input wire [          `TAK_LAYERS-1:0] sm_lane_valid,
    input wire [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input wire                             pat_wr_en,
    input wire [          `TAK_ROAD_W-1:0] pat_wr_addr,
    input wire [       `TAK_PATTERN_W-1:0] pat_wr_data,
    input wire                             pe_ready
);

  localparam NUM_BANKS = 1;
  localparam BANK_PATTERNS = 16;

  wire                        dp_flush = 1'b0;
  wire                        bank_idle;
  wire                        penc_idle;
  wire                        pe_valid;
  wire [     `TAK_KIND_W-1:0] pe_kind;
  wire [`TAK_ROAD_ITEM_W-1:0] pe_data;
  wire [                 1:0] ctx_release;
  wire [                 1:0] ctx_done;
  wire                        fire_valid;
  wire [   2*`TAK_DESC_W-1:0] ctx_desc;
  wire [    2*`TAK_TRL_W-1:0] ctx_trl;
  wire                        rd_ctx;
  wire [                 1:0] ctx_read;
  wire                        cand_valid;
  wire [                 3:0] cand_index;
  wire [   `TAK_BITMAP_W-1:0] cand_bitmap;
  wire                        leaf_load;
  wire                        leaf_take;

  tak_bank #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_bank (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .idle         (bank_idle),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .ctx_done     (ctx_done),
      .fire_valid   (fire_valid),
      .ctx_desc     (ctx_desc),
      .ctx_trl      (ctx_trl),
      .rd_ctx       (rd_ctx),
      .ctx_read     (ctx_read),
      .ctx_release  (ctx_release),
      .cand_valid   (cand_valid),
      .cand_index   (cand_index),
      .cand_bitmap  (cand_bitmap),
      .leaf_load    (leaf_load),
      .leaf_take    (leaf_take)
  );

  tak_penc #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_penc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_flush   (dp_flush),
      .idle       (penc_idle),
      .ctx_done   (ctx_done),
      .fire_valid (fire_valid),
      .ctx_desc   (ctx_desc),
      .ctx_trl    (ctx_trl),
      .rd_ctx     (rd_ctx),
      .ctx_read   (ctx_read),
      .cand_valid (cand_valid),
      .cand_index (cand_index),
      .cand_bitmap(cand_bitmap),
      .leaf_load  (leaf_load),
      .leaf_take  (leaf_take),
      .pe_valid   (pe_valid),
      .pe_ready   (pe_ready),
      .pe_kind    (pe_kind),
      .pe_data    (pe_data),
      .ctx_release(ctx_release)
  );

  tak_bank_ref_chk #(
      .NUM_BANKS    (NUM_BANKS),
      .BANK_PATTERNS(BANK_PATTERNS)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_flush     (dp_flush),
      .sm_valid     (sm_valid),
      .sm_kind      (sm_kind),
      .sm_lane_valid(sm_lane_valid),
      .sm_data      (sm_data),
      .pat_wr_en    (pat_wr_en),
      .pat_wr_addr  (pat_wr_addr),
      .pat_wr_data  (pat_wr_data),
      .pe_valid     (pe_valid),
      .pe_ready     (pe_ready),
      .pe_kind      (pe_kind),
      .pe_data      (pe_data)
  );

  // Ingress side: start gate, framing and context order
  reg        first_reg = 1'b1;
  reg  [1:0] busy_reg;
  reg        open_reg;
  reg        next_ctx_reg;

  wire       sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire       sm_trl = sm_valid && (sm_kind == `TAK_K_TRL);

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      busy_reg     <= 2'b00;
      open_reg     <= 1'b0;
      next_ctx_reg <= 1'b0;
    end else begin
      busy_reg <= (busy_reg & ~ctx_release) | ({2{sm_hdr}} & {next_ctx_reg, !next_ctx_reg});
      if (sm_hdr) begin
        open_reg     <= 1'b1;
        next_ctx_reg <= !next_ctx_reg;
      end
      if (sm_trl) open_reg <= 1'b0;
    end
  end

  integer l;
  always @* begin
    if (first_reg)
      assume (!rst_n);
      else assume (rst_n);
    if (sm_valid) assume (sm_kind != 2'd3);
    if (sm_hdr)
      assume (!open_reg && !busy_reg[next_ctx_reg] && sm_data[`TAK_D_CTX] == next_ctx_reg);
    if (sm_valid && !sm_hdr) assume (open_reg);
    // Superstrips of two bits keep the proof small and still reach every don't-care case
    for (l = 0; l < `TAK_LAYERS; l = l + 1) begin
      assume (sm_data[32*l+18+:14] == 14'd0);
      assume (pat_wr_data[18*l+2+:14] == 14'd0);
    end
    if (pat_wr_en) begin
      assume (!sm_valid && !open_reg && busy_reg == 2'b00);
      assume (pat_wr_addr[`TAK_ROAD_W-1:4] == 8'd0);
    end
  end

endmodule
