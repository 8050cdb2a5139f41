// The tak_ram_1p builds with pad bits, each macro's word at one tracked line and its read register
`include "tak_defs.vh"

module tak_ram_1p_pad_side (
    input  wire                  clk,
    input  wire [           3:0] en,
    input  wire [           3:0] wr,
    input  wire [          11:0] addr,
    input  wire [`TAK_TRACK_W:0] wr_data,
    input  wire [          10:0] line,
    output wire [         143:0] rw_rd_data,
    output wire                  rw_rd_row,
    output wire [      8*39-1:0] rw_words,
    output wire [      8*39-1:0] rw_reads,
    output wire [          40:0] hit_rd_data,
    output wire [          63:0] hit_words,
    output wire [          63:0] hit_reads,
    output wire [          32:0] mon_rd_data,
    output wire [          63:0] mon_words,
    output wire [          63:0] mon_reads,
    output wire [`TAK_TRACK_W:0] trk_rd_data,
    output wire [         319:0] trk_words,
    output wire [         319:0] trk_reads
);

  tak_ram_1p #(
      .WIDTH (144),
      .DEPTH (4096),
      .ADDR_W(12)
  ) u_rw (
      .clk    (clk),
      .en     (en[0]),
      .wr     (wr[0]),
      .addr   (addr),
      .wr_data(wr_data[143:0]),
      .rd_data(rw_rd_data)
  );

  tak_ram_1p #(
      .WIDTH (41),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_hit (
      .clk    (clk),
      .en     (en[1]),
      .wr     (wr[1]),
      .addr   (addr[7:0]),
      .wr_data(wr_data[40:0]),
      .rd_data(hit_rd_data)
  );

  tak_ram_1p #(
      .WIDTH (33),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_mon (
      .clk    (clk),
      .en     (en[2]),
      .wr     (wr[2]),
      .addr   (addr[7:0]),
      .wr_data(wr_data[32:0]),
      .rd_data(mon_rd_data)
  );

  tak_ram_1p #(
      .WIDTH (`TAK_TRACK_W + 1),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_trk (
      .clk    (clk),
      .en     (en[3]),
      .wr     (wr[3]),
      .addr   (addr[7:0]),
      .wr_data(wr_data),
      .rd_data(trk_rd_data)
  );

  assign rw_rd_row = u_rw.g_macros.rd_row_reg;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < 2; row = row + 1) begin : g_rw_row
      for (col = 0; col < 4; col = col + 1) begin : g_rw_col
        assign rw_words[(4*row+col)*39+:39] =
            u_rw.g_macros.g_row[row].g_col[col].g_ram_2048x39.u_macro.u_core.mem_reg[line];
        assign rw_reads[(4*row+col)*39+:39] =
            u_rw.g_macros.g_row[row].g_col[col].g_ram_2048x39.u_macro.u_core.rd_data_reg;
      end
    end
    for (col = 0; col < 5; col = col + 1) begin : g_trk_col
      assign trk_words[col*64+:64] =
          u_trk.g_macros.g_row[0].g_col[col].g_ram_256x64.u_macro.u_core.mem_reg[line[7:0]];
      assign trk_reads[col*64+:64] =
          u_trk.g_macros.g_row[0].g_col[col].g_ram_256x64.u_macro.u_core.rd_data_reg;
    end
  endgenerate

  assign hit_words = u_hit.g_macros.g_row[0].g_col[0].g_ram_256x64.u_macro.u_core.mem_reg[line[7:0]];
  assign hit_reads = u_hit.g_macros.g_row[0].g_col[0].g_ram_256x64.u_macro.u_core.rd_data_reg;
  assign mon_words = u_mon.g_macros.g_row[0].g_col[0].g_ram_256x64.u_macro.u_core.mem_reg[line[7:0]];
  assign mon_reads = u_mon.g_macros.g_row[0].g_col[0].g_ram_256x64.u_macro.u_core.rd_data_reg;

endmodule
