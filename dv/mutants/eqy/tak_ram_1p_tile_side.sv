// The 256-word tak_ram_1p builds, each with its data word at one tracked line and its read register
`include "tak_defs.vh"

module tak_ram_1p_tile_view #(
    parameter WIDTH = 64,
    parameter WIDE  = 0
) (
    input  wire             clk,
    input  wire             en,
    input  wire             wr,
    input  wire [      7:0] addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire [      7:0] line,
    output wire [WIDTH-1:0] rd_data,
    output wire [WIDTH-1:0] word,
    output wire [WIDTH-1:0] read
);

  // WIDE names the 2048 x 39 macro, which the row picks for these builds
  localparam MACRO_W = WIDE ? 39 : 64;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;

  tak_ram_1p #(
      .WIDTH (WIDTH),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_ram (
      .clk    (clk),
      .en     (en),
      .wr     (wr),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  wire [COLS*MACRO_W-1:0] words;
  wire [COLS*MACRO_W-1:0] reads;

  genvar col;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col
      if (WIDE) begin : g_wide
        assign words[col*MACRO_W+:MACRO_W] =
            u_ram.g_macros.g_row[0].g_col[col].g_ram_2048x39.u_macro.u_core.mem_reg[{
          3'd0, line
        }];
        assign reads[col*MACRO_W+:MACRO_W] =
            u_ram.g_macros.g_row[0].g_col[col].g_ram_2048x39.u_macro.u_core.rd_data_reg;
      end else begin : g_narrow
        assign words[col*MACRO_W+:MACRO_W] =
            u_ram.g_macros.g_row[0].g_col[col].g_ram_256x64.u_macro.u_core.mem_reg[line];
        assign reads[col*MACRO_W+:MACRO_W] =
            u_ram.g_macros.g_row[0].g_col[col].g_ram_256x64.u_macro.u_core.rd_data_reg;
      end
    end
  endgenerate

  assign word = words[WIDTH-1:0];
  assign read = reads[WIDTH-1:0];

endmodule

module tak_ram_1p_tile_side #(
    parameter WIDE = 0
) (
    input  wire                  clk,
    input  wire [           3:0] en,
    input  wire [           3:0] wr,
    input  wire [           7:0] addr,
    input  wire [`TAK_TRACK_W:0] wr_data,
    input  wire [           7:0] line,
    output wire [          63:0] fit_rd_data,
    output wire [          63:0] fit_word,
    output wire [          63:0] fit_read,
    output wire [          40:0] hit_rd_data,
    output wire [          40:0] hit_word,
    output wire [          40:0] hit_read,
    output wire [          32:0] mon_rd_data,
    output wire [          32:0] mon_word,
    output wire [          32:0] mon_read,
    output wire [`TAK_TRACK_W:0] trk_rd_data,
    output wire [`TAK_TRACK_W:0] trk_word,
    output wire [`TAK_TRACK_W:0] trk_read
);

  tak_ram_1p_tile_view #(
      .WIDTH(64),
      .WIDE (WIDE)
  ) u_fit (
      .clk    (clk),
      .en     (en[0]),
      .wr     (wr[0]),
      .addr   (addr),
      .wr_data(wr_data[63:0]),
      .line   (line),
      .rd_data(fit_rd_data),
      .word   (fit_word),
      .read   (fit_read)
  );

  tak_ram_1p_tile_view #(
      .WIDTH(41),
      .WIDE (WIDE)
  ) u_hit (
      .clk    (clk),
      .en     (en[1]),
      .wr     (wr[1]),
      .addr   (addr),
      .wr_data(wr_data[40:0]),
      .line   (line),
      .rd_data(hit_rd_data),
      .word   (hit_word),
      .read   (hit_read)
  );

  tak_ram_1p_tile_view #(
      .WIDTH(33),
      .WIDE (WIDE)
  ) u_mon (
      .clk    (clk),
      .en     (en[2]),
      .wr     (wr[2]),
      .addr   (addr),
      .wr_data(wr_data[32:0]),
      .line   (line),
      .rd_data(mon_rd_data),
      .word   (mon_word),
      .read   (mon_read)
  );

  tak_ram_1p_tile_view #(
      .WIDTH(`TAK_TRACK_W + 1),
      .WIDE (WIDE)
  ) u_trk (
      .clk    (clk),
      .en     (en[3]),
      .wr     (wr[3]),
      .addr   (addr),
      .wr_data(wr_data),
      .line   (line),
      .rd_data(trk_rd_data),
      .word   (trk_word),
      .read   (trk_read)
  );

endmodule
