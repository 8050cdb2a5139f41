// Superstrip map. Each lane looks up its module entry in the layer's table,
// subtracts the module origin, shifts by the strip width and checks the result
// against the module's superstrip count. Hits of in-sector modules within range
// leave with their superstrip; the rest are dropped and counted or flagged. The
// pipeline has a fixed latency of four cycles and fills the trailer's HITS,
// OUT_SECTOR and SS_RANGE fields.
`include "tak_defs.vh"

module tak_ssmap (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             dp_flush_next,
    // IG stream
    input  wire                             ig_valid,
    input  wire [          `TAK_KIND_W-1:0] ig_kind,
    input  wire [          `TAK_LAYERS-1:0] ig_lane_valid,
    input  wire [`TAK_LAYERS*`TAK_IL_W-1:0] ig_data,
    // module table writes
    input  wire                             mt_wr_en,
    input  wire [                     10:0] mt_wr_addr,
    input  wire [            `TAK_MT_W-1:0] mt_wr_data,
    // SM stream
    output wire                             sm_valid,
    output wire [          `TAK_KIND_W-1:0] sm_kind,
    output wire [          `TAK_LAYERS-1:0] sm_lane_valid,
    output wire [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    output wire                             idle
);

  localparam LAYERS = `TAK_LAYERS;
  localparam MODULES = 256;
  localparam MODULE_W = `TAK_MODULE_W;
  localparam ENTRY_W = 52;
  localparam INFO_W = `TAK_INFO_W;
  localparam COORD_W = `TAK_COORD_W;
  localparam SS_W = `TAK_SS_W;
  localparam OFF_W = COORD_W + 1;
  localparam SHIFT_W = 4;
  localparam COUNT_W = 12;
  localparam OUT_W = LAYERS * `TAK_SL_W;

  // Table entry in RAM, valid and in-sector bits in flops
  localparam E_ORIGIN_LSB = 0;
  localparam E_SHIFT_LSB = 16;
  localparam E_BASE_LSB = 20;
  localparam E_COUNT_LSB = 36;

  reg     [LAYERS*MODULES-1:0] entry_valid_reg;
  reg     [LAYERS*MODULES-1:0] in_sector_reg;

  wire    [        LAYERS-1:0] table_wr_layer;
  wire    [LAYERS*ENTRY_W-1:0] entry;

  // Stage 1: table read
  reg                          s1_valid_reg;
  reg     [   `TAK_KIND_W-1:0] s1_kind_reg;
  reg     [        LAYERS-1:0] s1_lane_reg;
  reg     [        LAYERS-1:0] s1_entry_valid_reg;
  reg     [        LAYERS-1:0] s1_in_sector_reg;
  reg     [        INFO_W-1:0] s1_payload_reg;

  // Stage 2: offset
  reg                          s2_valid_reg;
  reg     [   `TAK_KIND_W-1:0] s2_kind_reg;
  reg     [        LAYERS-1:0] s2_candidate_reg;
  reg     [        LAYERS-1:0] s2_invalid_reg;
  reg     [        LAYERS-1:0] s2_out_sector_reg;
  reg     [        INFO_W-1:0] s2_payload_reg;
  reg     [  LAYERS*OFF_W-1:0] s2_offset_reg;
  reg     [LAYERS*SHIFT_W-1:0] s2_shift_reg;
  reg     [   LAYERS*SS_W-1:0] s2_base_reg;
  reg     [   LAYERS*SS_W-1:0] s2_count_reg;

  // Stage 3: superstrip and range
  reg                          s3_valid_reg;
  reg     [   `TAK_KIND_W-1:0] s3_kind_reg;
  reg     [        LAYERS-1:0] s3_stored_reg;
  reg     [        LAYERS-1:0] s3_range_reg;
  reg     [        LAYERS-1:0] s3_out_sector_reg;
  reg     [        INFO_W-1:0] s3_payload_reg;
  reg     [   LAYERS*SS_W-1:0] s3_ss_reg;

  // Event counts
  reg     [       COUNT_W-1:0] hits_reg;
  reg     [       COUNT_W-1:0] out_sector_reg;
  reg                          ss_range_reg;

  // Output stage
  reg                          out_valid_reg;
  reg     [   `TAK_KIND_W-1:0] out_kind_reg;
  reg     [        LAYERS-1:0] out_lane_reg;
  reg     [         OUT_W-1:0] out_data_reg;

  integer                      l;
  genvar g;

  // Flush copy, taken from the next-state value of the control register so that the broadcast
  // has a whole cycle to reach this unit
  reg dp_flush_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_flush_reg <= 1'b0;
    end else begin
      dp_flush_reg <= dp_flush_next;
    end
  end

  // Table write and read
  wire [2:0] wr_layer = mt_wr_addr[10:8];
  wire [MODULE_W-1:0] wr_module = mt_wr_addr[7:0];
  wire ig_hits = ig_valid && (ig_kind == `TAK_K_DATA);

  generate
    for (g = 0; g < LAYERS; g = g + 1) begin : g_table
      assign table_wr_layer[g] = mt_wr_en && (wr_layer == g);

      tak_ram_1r1w #(
          .WIDTH (ENTRY_W),
          .DEPTH (MODULES),
          .ADDR_W(MODULE_W)
      ) u_table (
          .clk    (clk),
          .wr_en  (table_wr_layer[g]),
          .wr_addr(wr_module),
          .wr_data(mt_wr_data[ENTRY_W-1:0]),
          .rd_en  (ig_hits && ig_lane_valid[g]),
          .rd_addr(ig_data[g*`TAK_IL_W+16+:MODULE_W]),
          .rd_data(entry[g*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {(LAYERS * MODULES) {1'b0}};
      in_sector_reg   <= {(LAYERS * MODULES) {1'b0}};
    end else if (mt_wr_en) begin
      entry_valid_reg[mt_wr_addr] <= mt_wr_data[`TAK_MT_VALID];
      in_sector_reg[mt_wr_addr]   <= mt_wr_data[`TAK_MT_IN_SECTOR];
    end
  end

  // Stage 1
  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= ig_valid;
    end
  end

  always @(posedge clk) begin
    s1_kind_reg <= ig_kind;
    s1_lane_reg <= ig_hits ? ig_lane_valid : {LAYERS{1'b0}};
    for (l = 0; l < LAYERS; l = l + 1) begin
      s1_entry_valid_reg[l] <= entry_valid_reg[{l[2:0], ig_data[l*`TAK_IL_W+16+:MODULE_W]}];
      s1_in_sector_reg[l]   <= in_sector_reg[{l[2:0], ig_data[l*`TAK_IL_W+16+:MODULE_W]}];
    end
    if (ig_kind == `TAK_K_DATA) begin
      for (l = 0; l < LAYERS; l = l + 1) begin
        s1_payload_reg[l*COORD_W+:COORD_W] <= ig_data[l*`TAK_IL_W+:COORD_W];
      end
      s1_payload_reg[INFO_W-1:LAYERS*COORD_W] <= {(INFO_W - LAYERS * COORD_W) {1'b0}};
    end else begin
      s1_payload_reg <= ig_data[INFO_W-1:0];
    end
  end

  // Stage 2
  reg [LAYERS*OFF_W-1:0] offset;
  reg [OFF_W-1:0] coord_ext;
  reg [OFF_W-1:0] origin_ext;

  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      coord_ext = {s1_payload_reg[l*COORD_W+COORD_W-1], s1_payload_reg[l*COORD_W+:COORD_W]};
      origin_ext = {
        entry[l*ENTRY_W+E_ORIGIN_LSB+COORD_W-1], entry[l*ENTRY_W+E_ORIGIN_LSB+:COORD_W]
      };
      offset[l*OFF_W+:OFF_W] = coord_ext - origin_ext;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_kind_reg       <= s1_kind_reg;
    s2_payload_reg    <= s1_payload_reg;
    s2_invalid_reg    <= s1_lane_reg & ~s1_entry_valid_reg;
    s2_out_sector_reg <= s1_lane_reg & s1_entry_valid_reg & ~s1_in_sector_reg;
    s2_candidate_reg  <= s1_lane_reg & s1_entry_valid_reg & s1_in_sector_reg;
    s2_offset_reg     <= offset;
    for (l = 0; l < LAYERS; l = l + 1) begin
      s2_shift_reg[l*SHIFT_W+:SHIFT_W] <= entry[l*ENTRY_W+E_SHIFT_LSB+:SHIFT_W];
      s2_base_reg[l*SS_W+:SS_W]        <= entry[l*ENTRY_W+E_BASE_LSB+:SS_W];
      s2_count_reg[l*SS_W+:SS_W]       <= entry[l*ENTRY_W+E_COUNT_LSB+:SS_W];
    end
  end

  // Stage 3
  reg [LAYERS-1:0] out_of_range;
  reg [LAYERS*SS_W-1:0] superstrip;
  reg [SS_W-1:0] strip;

  always @(*) begin
    for (l = 0; l < LAYERS; l = l + 1) begin
      strip = s2_offset_reg[l*OFF_W+:SS_W] >> s2_shift_reg[l*SHIFT_W+:SHIFT_W];
      out_of_range[l] = s2_offset_reg[l*OFF_W+OFF_W-1] || (strip >= s2_count_reg[l*SS_W+:SS_W]);
      superstrip[l*SS_W+:SS_W] = s2_base_reg[l*SS_W+:SS_W] + strip;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_kind_reg       <= s2_kind_reg;
    s3_payload_reg    <= s2_payload_reg;
    s3_stored_reg     <= s2_candidate_reg & ~out_of_range;
    s3_range_reg      <= s2_invalid_reg | (s2_candidate_reg & out_of_range);
    s3_out_sector_reg <= s2_out_sector_reg;
    s3_ss_reg         <= superstrip;
  end

  // Event counts
  function [3:0] count_ones;
    input [LAYERS-1:0] bits;
    integer i;
    begin
      count_ones = 4'd0;
      for (i = 0; i < LAYERS; i = i + 1) begin
        count_ones = count_ones + {3'd0, bits[i]};
      end
    end
  endfunction

  wire s3_hits = s3_valid_reg && (s3_kind_reg == `TAK_K_DATA);
  wire s3_header = s3_valid_reg && (s3_kind_reg == `TAK_K_HDR);

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg || s3_header) begin
      hits_reg       <= {COUNT_W{1'b0}};
      out_sector_reg <= {COUNT_W{1'b0}};
      ss_range_reg   <= 1'b0;
    end else if (s3_hits) begin
      hits_reg       <= hits_reg + {{(COUNT_W - 4) {1'b0}}, count_ones(s3_stored_reg)};
      out_sector_reg <= out_sector_reg + {{(COUNT_W - 4) {1'b0}}, count_ones(s3_out_sector_reg)};
      ss_range_reg   <= ss_range_reg || (|s3_range_reg);
    end
  end

  // Output stage
  reg [INFO_W-1:0] trailer;
  always @(*) begin
    trailer = s3_payload_reg;
    trailer[`TAK_F_SS_RANGE] = s3_payload_reg[`TAK_F_SS_RANGE] || ss_range_reg;
    trailer[`TAK_T_HITS] = hits_reg;
    trailer[`TAK_T_OUT_SECTOR] = out_sector_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || dp_flush_reg) begin
      out_valid_reg <= 1'b0;
      out_lane_reg  <= {LAYERS{1'b0}};
    end else begin
      out_valid_reg <= s3_valid_reg;
      out_lane_reg  <= s3_hits ? s3_stored_reg : {LAYERS{1'b0}};
    end
  end

  always @(posedge clk) begin
    out_kind_reg <= s3_kind_reg;
    if (s3_kind_reg == `TAK_K_DATA) begin
      for (l = 0; l < LAYERS; l = l + 1) begin
        out_data_reg[l*`TAK_SL_W+:`TAK_SL_W] <= {
          s3_ss_reg[l*SS_W+:SS_W], s3_payload_reg[l*COORD_W+:COORD_W]
        };
      end
    end else if (s3_kind_reg == `TAK_K_TRL) begin
      out_data_reg <= {{(OUT_W - INFO_W) {1'b0}}, trailer};
    end else begin
      out_data_reg <= {{(OUT_W - INFO_W) {1'b0}}, s3_payload_reg};
    end
  end

  assign sm_valid      = out_valid_reg;
  assign sm_kind       = out_kind_reg;
  assign sm_lane_valid = out_lane_reg;
  assign sm_data       = out_data_reg;
  assign idle          = !s1_valid_reg && !s2_valid_reg && !s3_valid_reg && !out_valid_reg;

endmodule
