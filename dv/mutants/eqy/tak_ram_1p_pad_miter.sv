// Miter of the tak_ram_1p builds with pad bits against a copy with the pad row applied
module tak_ram_1p_pad_pair #(
    parameter WIDTH    = 41,
    parameter MACRO_W  = 64,
    parameter MACRO_AW = 8,
    parameter ROWS     = 1,
    parameter COLS     = 1,
    parameter ADDR_W   = 8
) (
    input wire                         clk,
    input wire                         first,
    input wire                         en,
    input wire                         wr,
    input wire [           ADDR_W-1:0] addr,
    input wire [         MACRO_AW-1:0] line,
    input wire [ROWS*COLS*MACRO_W-1:0] gold_words,
    input wire [ROWS*COLS*MACRO_W-1:0] gate_words,
    input wire [ROWS*COLS*MACRO_W-1:0] gold_reads,
    input wire [ROWS*COLS*MACRO_W-1:0] gate_reads,
    input wire                         gold_row,
    input wire                         gate_row,
    input wire [            WIDTH-1:0] gold_rd_data,
    input wire [            WIDTH-1:0] gate_rd_data
);

  // Bits of each macro that hold data, the pad of the last column left out
  wire [ROWS*COLS*MACRO_W-1:0] used;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam BITS = (col < COLS - 1) ? MACRO_W : WIDTH - col * MACRO_W;
        assign used[(COLS*row+col)*MACRO_W+:MACRO_W] = {{(MACRO_W - BITS) {1'b0}}, {BITS{1'b1}}};
      end
    end
  endgenerate

  // Line of the last read of each row, since the first cycle
  reg [ROWS-1:0] seen_reg = {ROWS{1'b0}};
  reg [MACRO_AW-1:0] last_reg[0:ROWS-1];
  wire [31:0] row_index = {{(32 - ADDR_W) {1'b0}}, addr} >> MACRO_AW;

  integer r;
  always @(posedge clk) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      if (en && !wr && (row_index == r)) begin
        seen_reg[r] <= 1'b1;
        last_reg[r] <= addr[MACRO_AW-1:0];
      end
    end
  end

  // A read register is paired while its last read is the tracked line or it has not read yet
  reg [ROWS-1:0] tracked;
  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      tracked[r] = !seen_reg[r] || (last_reg[r] == line);
    end
  end

  wire words_same = ((gold_words ^ gate_words) & used) == 0;
  wire out_row = (ROWS > 1) ? gold_row : 1'b0;

  integer m;
  reg reads_same;
  always @(*) begin
    reads_same = 1'b1;
    for (m = 0; m < ROWS * COLS; m = m + 1) begin
      if (tracked[m/COLS] && (((gold_reads[m*MACRO_W+:MACRO_W] ^ gate_reads[m*MACRO_W+:MACRO_W]) &
                               used[m*MACRO_W+:MACRO_W]) != 0)) begin
        reads_same = 1'b0;
      end
    end
  end

  always @(*) begin
    if (first) begin
      assume (words_same && reads_same && (gold_row == gate_row));
    end
    assert (words_same);
    assert (reads_same);
    assert (gold_row == gate_row);
    if (tracked[out_row]) begin
      assert (gold_rd_data == gate_rd_data);
    end
  end

endmodule

module tak_ram_1p_pad_miter (
    input wire         clk,
    input wire [  3:0] en,
    input wire [  3:0] wr,
    input wire [ 11:0] addr,
    input wire [256:0] wr_data
);

  (* anyconst *) reg [10:0] line;

  reg first_reg = 1'b1;
  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire [143:0] gold_rw_rd_data, gate_rw_rd_data;
  wire gold_rw_rd_row, gate_rw_rd_row;
  wire [8*39-1:0] gold_rw_words, gate_rw_words, gold_rw_reads, gate_rw_reads;
  wire [40:0] gold_hit_rd_data, gate_hit_rd_data;
  wire [63:0] gold_hit_words, gate_hit_words, gold_hit_reads, gate_hit_reads;
  wire [32:0] gold_mon_rd_data, gate_mon_rd_data;
  wire [63:0] gold_mon_words, gate_mon_words, gold_mon_reads, gate_mon_reads;
  wire [256:0] gold_trk_rd_data, gate_trk_rd_data;
  wire [319:0] gold_trk_words, gate_trk_words, gold_trk_reads, gate_trk_reads;

  gold_side u_gold (
      .clk        (clk),
      .en         (en),
      .wr         (wr),
      .addr       (addr),
      .wr_data    (wr_data),
      .line       (line),
      .rw_rd_data (gold_rw_rd_data),
      .rw_rd_row  (gold_rw_rd_row),
      .rw_words   (gold_rw_words),
      .rw_reads   (gold_rw_reads),
      .hit_rd_data(gold_hit_rd_data),
      .hit_words  (gold_hit_words),
      .hit_reads  (gold_hit_reads),
      .mon_rd_data(gold_mon_rd_data),
      .mon_words  (gold_mon_words),
      .mon_reads  (gold_mon_reads),
      .trk_rd_data(gold_trk_rd_data),
      .trk_words  (gold_trk_words),
      .trk_reads  (gold_trk_reads)
  );

  gate_side u_gate (
      .clk        (clk),
      .en         (en),
      .wr         (wr),
      .addr       (addr),
      .wr_data    (wr_data),
      .line       (line),
      .rw_rd_data (gate_rw_rd_data),
      .rw_rd_row  (gate_rw_rd_row),
      .rw_words   (gate_rw_words),
      .rw_reads   (gate_rw_reads),
      .hit_rd_data(gate_hit_rd_data),
      .hit_words  (gate_hit_words),
      .hit_reads  (gate_hit_reads),
      .mon_rd_data(gate_mon_rd_data),
      .mon_words  (gate_mon_words),
      .mon_reads  (gate_mon_reads),
      .trk_rd_data(gate_trk_rd_data),
      .trk_words  (gate_trk_words),
      .trk_reads  (gate_trk_reads)
  );

  tak_ram_1p_pad_pair #(
      .WIDTH   (144),
      .MACRO_W (39),
      .MACRO_AW(11),
      .ROWS    (2),
      .COLS    (4),
      .ADDR_W  (12)
  ) u_rw (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[0]),
      .wr          (wr[0]),
      .addr        (addr),
      .line        (line),
      .gold_words  (gold_rw_words),
      .gate_words  (gate_rw_words),
      .gold_reads  (gold_rw_reads),
      .gate_reads  (gate_rw_reads),
      .gold_row    (gold_rw_rd_row),
      .gate_row    (gate_rw_rd_row),
      .gold_rd_data(gold_rw_rd_data),
      .gate_rd_data(gate_rw_rd_data)
  );

  tak_ram_1p_pad_pair #(
      .WIDTH(41)
  ) u_hit (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[1]),
      .wr          (wr[1]),
      .addr        (addr[7:0]),
      .line        (line[7:0]),
      .gold_words  (gold_hit_words),
      .gate_words  (gate_hit_words),
      .gold_reads  (gold_hit_reads),
      .gate_reads  (gate_hit_reads),
      .gold_row    (1'b0),
      .gate_row    (1'b0),
      .gold_rd_data(gold_hit_rd_data),
      .gate_rd_data(gate_hit_rd_data)
  );

  tak_ram_1p_pad_pair #(
      .WIDTH(33)
  ) u_mon (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[2]),
      .wr          (wr[2]),
      .addr        (addr[7:0]),
      .line        (line[7:0]),
      .gold_words  (gold_mon_words),
      .gate_words  (gate_mon_words),
      .gold_reads  (gold_mon_reads),
      .gate_reads  (gate_mon_reads),
      .gold_row    (1'b0),
      .gate_row    (1'b0),
      .gold_rd_data(gold_mon_rd_data),
      .gate_rd_data(gate_mon_rd_data)
  );

  tak_ram_1p_pad_pair #(
      .WIDTH(257),
      .COLS (5)
  ) u_trk (
      .clk         (clk),
      .first       (first_reg),
      .en          (en[3]),
      .wr          (wr[3]),
      .addr        (addr[7:0]),
      .line        (line[7:0]),
      .gold_words  (gold_trk_words),
      .gate_words  (gate_trk_words),
      .gold_reads  (gold_trk_reads),
      .gate_reads  (gate_trk_reads),
      .gold_row    (1'b0),
      .gate_row    (1'b0),
      .gold_rd_data(gold_trk_rd_data),
      .gate_rd_data(gate_trk_rd_data)
  );

endmodule
