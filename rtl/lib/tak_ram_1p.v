// Single-port RAM, registered read
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled in width and depth from the ASAP7
// single-port macro with the smallest total area. The macros have no write mask, so a word is
// never folded into a wider macro line. A write leaves the read register unchanged.
module tak_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              wr,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_BITS = 4096;

  // Candidate macros
  localparam RAM_2048X39 = 0;
  localparam RAM_256X64 = 1;

  function integer macro_width;
    input integer macro;
    macro_width = (macro == RAM_2048X39) ? 39 : 64;
  endfunction

  function integer macro_depth;
    input integer macro;
    macro_depth = (macro == RAM_2048X39) ? 2048 : 256;
  endfunction

  // Liberty area in 0.001 um2
  function integer macro_area;
    input integer macro;
    macro_area = (macro == RAM_2048X39) ? 3353857 : 687971;
  endfunction

  function integer tiles_of;
    input integer macro;
    tiles_of = ((DEPTH + macro_depth(
        macro
    ) - 1) / macro_depth(
        macro
    )) * ((WIDTH + macro_width(
        macro
    ) - 1) / macro_width(
        macro
    ));
  endfunction

  localparam MACRO = (tiles_of(
      RAM_2048X39
  ) * macro_area(
      RAM_2048X39
  ) <= tiles_of(
      RAM_256X64
  ) * macro_area(
      RAM_256X64
  )) ? RAM_2048X39 : RAM_256X64;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      tak_ram_1p_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk    (clk),
          .en     (en),
          .wr     (wr),
          .addr   (addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
    end else begin : g_macros
      localparam MACRO_W = macro_width(MACRO);
      localparam MACRO_D = macro_depth(MACRO);
      localparam MACRO_AW = $clog2(MACRO_D);
      localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;

      // Address split into row and macro line
      wire [31:0] index = {{(32 - ADDR_W) {1'b0}}, addr};
      wire [31:0] row_index = index >> MACRO_AW;

      reg [ROW_W-1:0] rd_row_reg;

      always @(posedge clk) begin
        if (en && !wr) begin
          rd_row_reg <= row_index[ROW_W-1:0];
        end
      end

      // Write line, padded to whole macros
      wire [COLS*MACRO_W-1:0] line_data;
      wire [COLS*MACRO_W-1:0] line_rd_data[0:ROWS-1];

      assign line_data[WIDTH-1:0] = wr_data;
      if (COLS * MACRO_W > WIDTH) begin : g_pad
        assign line_data[COLS*MACRO_W-1:WIDTH] = {(COLS * MACRO_W - WIDTH) {1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_index == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO == RAM_2048X39) begin : g_ram_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr),
                .addr_in(index[MACRO_AW-1:0]),
                .wd_in  (line_data[col*MACRO_W+:MACRO_W]),
                .rd_out (line_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_ram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (wr),
                .addr_in(index[MACRO_AW-1:0]),
                .wd_in  (line_data[col*MACRO_W+:MACRO_W]),
                .rd_out (line_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Row of the last read
      wire [COLS*MACRO_W-1:0] read_line;
      if (ROWS > 1) begin : g_row_mux
        assign read_line = line_rd_data[rd_row_reg];
      end else begin : g_one_row
        assign read_line = line_rd_data[0];
      end
      assign rd_data = read_line[WIDTH-1:0];

      wire unused_read = ^{index, row_index, rd_row_reg, read_line};
    end
  endgenerate

endmodule
