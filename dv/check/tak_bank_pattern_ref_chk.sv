// One pattern against a reference of its two contexts: match bits, kill and firing rule
`include "tak_defs.vh"

module tak_bank_pattern_ref_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      wr_en,
    input logic [`TAK_PATTERN_W-1:0] payload,
    input logic [   `TAK_LAYERS-1:0] hit_valid,
    input logic                      init,
    input logic                      ctx,
    input logic                      rd_ctx,
    input logic [               3:0] threshold,
    input logic [   `TAK_LAYERS-1:0] required,
    input logic [   `TAK_LAYERS-1:0] active,
    input logic                      kill_set,
    input logic                      avail,
    input logic [ `TAK_BITMAP_W-1:0] bitmap
);

  localparam int MASK_LSB = `TAK_LAYERS * `TAK_SS_W;

  logic [`TAK_PATTERN_W-1:0] word_reg;
  logic                      enable_reg;
  // Nothing is known before the first write, in the proof and from a random start in simulation
  logic                      word_known_reg = 1'b0;
  logic [   `TAK_LAYERS-1:0] match_reg   [2];
  logic [               1:0] kill_reg;
  logic [               1:0] known_reg;
  logic                      fired_reg;
  logic                      fired_known_reg;

  // Hit of layer l: superstrips equal outside the pattern's don't-care bits that the
  // event's width allows
  logic [`TAK_LAYERS-1:0] hits;
  always_comb begin
    for (int l = 0; l < `TAK_LAYERS; l++) begin
      logic [15:0] differ;
      logic [1:0] care_off;
      differ = payload[16*l+:16] ^ word_reg[18*l+:16];
      care_off = word_reg[18*l+16+:2] & payload[MASK_LSB+2*l+:2];
      hits[l] = hit_valid[l] && ((differ & ~{14'd0, care_off}) == 16'd0);
    end
  end

  wire [`TAK_LAYERS-1:0] matched = match_reg[rd_ctx] & active;
  logic [3:0] matched_count;
  always_comb begin
    matched_count = '0;
    for (int l = 0; l < `TAK_LAYERS; l++) matched_count = matched_count + 4'(matched[l]);
  end
  wire fires = enable_reg && (matched_count >= threshold) && ((required & ~matched) == '0);

  always_ff @(posedge clk) begin
    if (wr_en) word_reg <= payload;
  end

  // The word is not reset, so contexts are compared only once it has been written
  always_ff @(posedge clk) begin
    if (wr_en) word_known_reg <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_reg <= 1'b0;
    else if (wr_en) enable_reg <= |payload;
  end

  // Each context starts at its own init, and the other context's hits and kills leave it alone
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (init && ctx == 1'(c)) begin
        match_reg[c] <= '0;
        kill_reg[c]  <= 1'b0;
        known_reg[c] <= word_known_reg;
      end else begin
        if (ctx == 1'(c)) match_reg[c] <= match_reg[c] | hits;
        if (kill_set && rd_ctx == 1'(c)) kill_reg[c] <= 1'b1;
      end
    end
    if (!rst_n) known_reg <= 2'b00;
  end

  always_ff @(posedge clk) begin
    fired_reg       <= fires;
    fired_known_reg <= known_reg[rd_ctx] && rst_n;
  end

  wire bitmap_right = !known_reg[rd_ctx] || (bitmap == matched);
  wire avail_right = !(fired_known_reg && known_reg[rd_ctx]) || (avail == (fired_reg && !kill_reg[rd_ctx]));

  // verilog_format: off
`ifdef FORMAL
  initial begin
    known_reg       = 2'b00;
    fired_known_reg = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (bitmap_right);
      assert (avail_right);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_bitmap : assert property (bitmap_right);
  a_avail : assert property (avail_right);
`endif
// verilog_format: on

endmodule
