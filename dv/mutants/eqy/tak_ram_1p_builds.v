// Every tak_ram_1p parameter set of the shipped builds
`include "tak_defs.vh"

module tak_ram_1p_builds (
    input  wire                      clk,
    input  wire [               4:0] en,
    input  wire [               4:0] wr,
    input  wire [`TAK_ROAD_W-1:0]    addr,
    input  wire [`TAK_TRACK_W:0]     wr_data,
    output wire [`TAK_PATTERN_W-1:0] rd_rw,
    output wire [               63:0] rd_fit,
    output wire [               40:0] rd_spy_hit,
    output wire [               32:0] rd_spy_mon,
    output wire [    `TAK_TRACK_W:0] rd_spy_trk
);

  // rw patterns
  tak_ram_1p #(.WIDTH(`TAK_PATTERN_W), .DEPTH(1 << `TAK_ROAD_W), .ADDR_W(`TAK_ROAD_W)) u_rw (
      clk, en[0], wr[0], addr, wr_data[`TAK_PATTERN_W-1:0], rd_rw);

  // fitter constants
  tak_ram_1p #(.WIDTH(64), .DEPTH(`TAK_SECTORS), .ADDR_W(`TAK_SECTOR_W)) u_fit (
      clk, en[1], wr[1], addr[`TAK_SECTOR_W-1:0], wr_data[63:0], rd_fit);

  // spy buffers
  tak_ram_1p #(.WIDTH(41), .DEPTH(256), .ADDR_W(8)) u_spy_hit (
      clk, en[2], wr[2], addr[7:0], wr_data[40:0], rd_spy_hit);
  tak_ram_1p #(.WIDTH(33), .DEPTH(256), .ADDR_W(8)) u_spy_mon (
      clk, en[3], wr[3], addr[7:0], wr_data[32:0], rd_spy_mon);
  tak_ram_1p #(.WIDTH(`TAK_TRACK_W + 1), .DEPTH(256), .ADDR_W(8)) u_spy_trk (
      clk, en[4], wr[4], addr[7:0], wr_data[`TAK_TRACK_W:0], rd_spy_trk);

endmodule
