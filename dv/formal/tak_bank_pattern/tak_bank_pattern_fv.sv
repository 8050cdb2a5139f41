// One pattern with free tree inputs and free readout controls
`include "tak_defs.vh"

module tak_bank_pattern_fv (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      wr_en,
    input wire [`TAK_PATTERN_W-1:0] payload,
    input wire [   `TAK_LAYERS-1:0] hit_valid,
    input wire                      init,
    input wire                      ctx,
    input wire                      rd_ctx,
    input wire [               3:0] threshold,
    input wire [   `TAK_LAYERS-1:0] required,
    input wire [   `TAK_LAYERS-1:0] active,
    input wire                      kill_set
);

  wire                     avail;
  wire [`TAK_BITMAP_W-1:0] bitmap;

  tak_bank_pattern u_pattern (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .payload  (payload),
      .hit_valid(hit_valid),
      .init     (init),
      .ctx      (ctx),
      .rd_ctx   (rd_ctx),
      .threshold(threshold),
      .required (required),
      .active   (active),
      .kill_set (kill_set),
      .avail    (avail),
      .bitmap   (bitmap)
  );

  tak_bank_pattern_ref_chk u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (wr_en),
      .payload  (payload),
      .hit_valid(hit_valid),
      .init     (init),
      .ctx      (ctx),
      .rd_ctx   (rd_ctx),
      .threshold(threshold),
      .required (required),
      .active   (active),
      .kill_set (kill_set),
      .avail    (avail),
      .bitmap   (bitmap)
  );

  // Lemmas: the pattern's flops equal the reference wherever the reference is known
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  always @(posedge clk) begin
    if (!first_reg) begin
      assert (u_pattern.enable_reg == u_chk.enable_reg);
      if (u_chk.word_known_reg) assert (u_pattern.word_reg == u_chk.word_reg);
      if (u_chk.known_reg[0]) assert (u_pattern.match0_reg == u_chk.match_reg[0] && u_pattern.kill0_reg == u_chk.kill_reg[0]);
      if (u_chk.known_reg[1]) assert (u_pattern.match1_reg == u_chk.match_reg[1] && u_pattern.kill1_reg == u_chk.kill_reg[1]);
      if (u_chk.fired_known_reg) assert (u_pattern.fired_reg == u_chk.fired_reg);
      if (u_chk.known_reg != 2'b00) assert (u_chk.word_known_reg);
    end
  end

  always @(posedge clk) if (first_reg) assume (!rst_n);

endmodule
