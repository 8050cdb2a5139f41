// One read and one write port RAM, registered read
//
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the ASAP7 register-file
// macro with the smallest total area, in width and depth. A narrow word is folded, so that
// several words share one macro line and a write sets only its own lane through the write mask.
// A read of the address written in the same cycle returns the old word.
module tak_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_BITS = 4096;

  // Candidate macros
  localparam RF_128X64 = 0;
  localparam RF_32X46 = 1;

  function integer macro_width;
    input integer macro;
    macro_width = (macro == RF_128X64) ? 64 : 46;
  endfunction

  function integer macro_depth;
    input integer macro;
    macro_depth = (macro == RF_128X64) ? 128 : 32;
  endfunction

  // Liberty area in 0.001 um2
  function integer macro_area;
    input integer macro;
    macro_area = (macro == RF_128X64) ? 275188 : 82413;
  endfunction

  function integer fold_of;
    input integer macro;
    begin
      fold_of = 1;
      while ((2 * fold_of * WIDTH <= macro_width(
          macro
      )) && (2 * fold_of <= DEPTH)) begin
        fold_of = 2 * fold_of;
      end
    end
  endfunction

  function integer tiles_of;
    input integer macro;
    integer words;
    begin
      words = (DEPTH + fold_of(macro) - 1) / fold_of(macro);
      tiles_of = ((words + macro_depth(macro) - 1) / macro_depth(macro)) *
          ((fold_of(macro) * WIDTH + macro_width(macro) - 1) / macro_width(macro));
    end
  endfunction

  localparam MACRO = (tiles_of(
      RF_128X64
  ) * macro_area(
      RF_128X64
  ) <= tiles_of(
      RF_32X46
  ) * macro_area(
      RF_32X46
  )) ? RF_128X64 : RF_32X46;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      tak_ram_1r1w_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_macros
      localparam MACRO_W = macro_width(MACRO);
      localparam MACRO_D = macro_depth(MACRO);
      localparam MACRO_AW = $clog2(MACRO_D);
      localparam FOLD = fold_of(MACRO);
      localparam LANE_SHIFT = $clog2(FOLD);
      localparam LANE_W = (FOLD > 1) ? LANE_SHIFT : 1;
      localparam LINE_W = FOLD * WIDTH;
      localparam WORDS = (DEPTH + FOLD - 1) / FOLD;
      localparam ROWS = (WORDS + MACRO_D - 1) / MACRO_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam COLS = (LINE_W + MACRO_W - 1) / MACRO_W;

      // Address split into row, macro line and lane
      wire [31:0] wr_index = {{(32 - ADDR_W) {1'b0}}, wr_addr};
      wire [31:0] rd_index = {{(32 - ADDR_W) {1'b0}}, rd_addr};
      wire [31:0] wr_word = wr_index >> LANE_SHIFT;
      wire [31:0] rd_word = rd_index >> LANE_SHIFT;
      wire [31:0] wr_row = wr_word >> MACRO_AW;
      wire [31:0] rd_row = rd_word >> MACRO_AW;
      wire [31:0] wr_lane = wr_index & (FOLD - 1);
      wire [31:0] rd_lane = rd_index & (FOLD - 1);

      reg [ROW_W-1:0] rd_row_reg;
      reg [LANE_W-1:0] rd_lane_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg  <= rd_row[ROW_W-1:0];
          rd_lane_reg <= rd_lane[LANE_W-1:0];
        end
      end

      // Write line and lane mask, padded to whole macros
      wire [COLS*MACRO_W-1:0] line_data;
      wire [COLS*MACRO_W-1:0] line_mask;
      wire [COLS*MACRO_W-1:0] line_rd_data[0:ROWS-1];

      genvar lane;
      for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
        assign line_data[lane*WIDTH+:WIDTH] = wr_data;
        assign line_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == lane}};
      end

      if (COLS * MACRO_W > LINE_W) begin : g_pad
        assign line_data[COLS*MACRO_W-1:LINE_W] = {(COLS * MACRO_W - LINE_W) {1'b0}};
        assign line_mask[COLS*MACRO_W-1:LINE_W] = {(COLS * MACRO_W - LINE_W) {1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr = wr_en && (wr_row == row);
        wire row_rd = rd_en && (rd_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO == RF_128X64) begin : g_rf_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_word[MACRO_AW-1:0]),
                .rdata_out(line_rd_data[row][col*MACRO_W+:MACRO_W]),
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (wr_word[MACRO_AW-1:0]),
                .wdata_in (line_data[col*MACRO_W+:MACRO_W]),
                .wmask_in (line_mask[col*MACRO_W+:MACRO_W])
            );
          end else begin : g_rf_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (rd_word[MACRO_AW-1:0]),
                .rdata_out(line_rd_data[row][col*MACRO_W+:MACRO_W]),
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (wr_word[MACRO_AW-1:0]),
                .wdata_in (line_data[col*MACRO_W+:MACRO_W]),
                .wmask_in (line_mask[col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Row and lane of the last read
      wire [COLS*MACRO_W-1:0] read_line;
      if (ROWS > 1) begin : g_row_mux
        assign read_line = line_rd_data[rd_row_reg];
      end else begin : g_one_row
        assign read_line = line_rd_data[0];
      end
      assign rd_data = read_line[rd_lane_reg*WIDTH+:WIDTH];

      wire unused_index = ^{wr_index, rd_index, wr_word, rd_word, wr_row, rd_row, wr_lane, rd_lane,
                            rd_row_reg};
    end
  endgenerate

endmodule
