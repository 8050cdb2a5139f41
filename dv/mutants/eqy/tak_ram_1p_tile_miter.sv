// Miter of the 256-word tak_ram_1p builds against a copy that tiles them from the other macro
module tak_ram_1p_tile_pair #(
    parameter WIDTH = 64
) (
    input wire             clk,
    input wire             first,
    input wire             en,
    input wire             wr,
    input wire [      7:0] addr,
    input wire [      7:0] line,
    input wire [WIDTH-1:0] gold_word,
    input wire [WIDTH-1:0] gate_word,
    input wire [WIDTH-1:0] gold_read,
    input wire [WIDTH-1:0] gate_read,
    input wire [WIDTH-1:0] gold_rd_data,
    input wire [WIDTH-1:0] gate_rd_data
);

  // Line of the last read since the first cycle
  reg seen_reg = 1'b0;
  reg [7:0] last_reg;

  always @(posedge clk) begin
    if (en && !wr) begin
      seen_reg <= 1'b1;
      last_reg <= addr;
    end
  end

  wire tracked = !seen_reg || (last_reg == line);

  always @(*) begin
    if (first) begin
      assume ((gold_word == gate_word) && (gold_read == gate_read));
    end
    assert (gold_word == gate_word);
    if (tracked) begin
      assert (gold_read == gate_read);
      assert (gold_rd_data == gate_rd_data);
    end
  end

endmodule

module tak_ram_1p_tile_miter (
    input wire         clk,
    input wire [  3:0] en,
    input wire [  3:0] wr,
    input wire [  7:0] addr,
    input wire [256:0] wr_data
);

  (* anyconst *) reg [7:0] line;

  reg first_reg = 1'b1;
  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire [63:0] gold_fit_rd_data, gate_fit_rd_data, gold_fit_word, gate_fit_word;
  wire [63:0] gold_fit_read, gate_fit_read;
  wire [40:0] gold_hit_rd_data, gate_hit_rd_data, gold_hit_word, gate_hit_word;
  wire [40:0] gold_hit_read, gate_hit_read;
  wire [32:0] gold_mon_rd_data, gate_mon_rd_data, gold_mon_word, gate_mon_word;
  wire [32:0] gold_mon_read, gate_mon_read;
  wire [256:0] gold_trk_rd_data, gate_trk_rd_data, gold_trk_word, gate_trk_word;
  wire [256:0] gold_trk_read, gate_trk_read;

  gold_side u_gold (
      .clk        (clk),
      .en         (en),
      .wr         (wr),
      .addr       (addr),
      .wr_data    (wr_data),
      .line       (line),
      .fit_rd_data(gold_fit_rd_data),
      .fit_word   (gold_fit_word),
      .fit_read   (gold_fit_read),
      .hit_rd_data(gold_hit_rd_data),
      .hit_word   (gold_hit_word),
      .hit_read   (gold_hit_read),
      .mon_rd_data(gold_mon_rd_data),
      .mon_word   (gold_mon_word),
      .mon_read   (gold_mon_read),
      .trk_rd_data(gold_trk_rd_data),
      .trk_word   (gold_trk_word),
      .trk_read   (gold_trk_read)
  );

  gate_side u_gate (
      .clk        (clk),
      .en         (en),
      .wr         (wr),
      .addr       (addr),
      .wr_data    (wr_data),
      .line       (line),
      .fit_rd_data(gate_fit_rd_data),
      .fit_word   (gate_fit_word),
      .fit_read   (gate_fit_read),
      .hit_rd_data(gate_hit_rd_data),
      .hit_word   (gate_hit_word),
      .hit_read   (gate_hit_read),
      .mon_rd_data(gate_mon_rd_data),
      .mon_word   (gate_mon_word),
      .mon_read   (gate_mon_read),
      .trk_rd_data(gate_trk_rd_data),
      .trk_word   (gate_trk_word),
      .trk_read   (gate_trk_read)
  );

  tak_ram_1p_tile_pair #(
      .WIDTH(64)
  ) u_fit (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[0]),
      .wr          (wr[0]),
      .addr        (addr),
      .line        (line),
      .gold_word   (gold_fit_word),
      .gate_word   (gate_fit_word),
      .gold_read   (gold_fit_read),
      .gate_read   (gate_fit_read),
      .gold_rd_data(gold_fit_rd_data),
      .gate_rd_data(gate_fit_rd_data)
  );

  tak_ram_1p_tile_pair #(
      .WIDTH(41)
  ) u_hit (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[1]),
      .wr          (wr[1]),
      .addr        (addr),
      .line        (line),
      .gold_word   (gold_hit_word),
      .gate_word   (gate_hit_word),
      .gold_read   (gold_hit_read),
      .gate_read   (gate_hit_read),
      .gold_rd_data(gold_hit_rd_data),
      .gate_rd_data(gate_hit_rd_data)
  );

  tak_ram_1p_tile_pair #(
      .WIDTH(33)
  ) u_mon (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[2]),
      .wr          (wr[2]),
      .addr        (addr),
      .line        (line),
      .gold_word   (gold_mon_word),
      .gate_word   (gate_mon_word),
      .gold_read   (gold_mon_read),
      .gate_read   (gate_mon_read),
      .gold_rd_data(gold_mon_rd_data),
      .gate_rd_data(gate_mon_rd_data)
  );

  tak_ram_1p_tile_pair #(
      .WIDTH(257)
  ) u_trk (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[3]),
      .wr          (wr[3]),
      .addr        (addr),
      .line        (line),
      .gold_word   (gold_trk_word),
      .gate_word   (gate_trk_word),
      .gold_read   (gold_trk_read),
      .gate_read   (gate_trk_read),
      .gold_rd_data(gold_trk_rd_data),
      .gate_rd_data(gate_trk_rd_data)
  );

endmodule
