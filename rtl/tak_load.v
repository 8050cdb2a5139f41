`include "tak_defs.vh"

// Load packet decoder for s_load. A header beat names the target table, the
// start address and the entry count, and the data beats that follow are
// unpacked into one write per entry (one per beat for constant sets). Entries
// that land in an address hole are dropped and flagged, and a packet whose
// length disagrees with tlast is flagged and drained to its tlast.
module tak_load #(
    parameter NUM_BANKS     = 8,
    parameter BANK_PATTERNS = 512
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        allow,
    input  wire [     `TAK_LOAD_W-1:0] s_load_tdata,
    input  wire                        s_load_tvalid,
    output wire                        s_load_tready,
    input  wire                        s_load_tlast,
    output wire                        open,
    output reg                         flag_hole,
    output reg                         flag_format,
    output reg                         pat_wr_en,
    output reg  [     `TAK_ROAD_W-1:0] pat_wr_addr,
    output reg  [  `TAK_PATTERN_W-1:0] pat_wr_data,
    output reg                         mt_wr_en,
    output reg  [  `TAK_MT_ADDR_W-1:0] mt_wr_addr,
    output reg  [       `TAK_MT_W-1:0] mt_wr_data,
    output reg                         sec_wr_en,
    output reg  [     `TAK_ROAD_W-1:0] sec_wr_addr,
    output reg  [   `TAK_SECTOR_W-1:0] sec_wr_data,
    output reg                         cst_wr_en,
    output reg  [   `TAK_SECTOR_W-1:0] cst_wr_addr,
    output reg  [`TAK_CSET_WORD_W-1:0] cst_wr_word,
    output reg  [     `TAK_LOAD_W-1:0] cst_wr_data
);

  localparam ST_HEADER = 2'd0;
  localparam ST_DATA = 2'd1;
  localparam ST_DRAIN = 2'd2;

  // Entry address, wrapping from 0xFFFF to 0 like the header field
  localparam ADDR_W = 16;
  localparam MODULE_ENTRIES = 2048;
  localparam SECTOR_ENTRIES = 4096;
  localparam CONST_ENTRIES = 256;
  localparam [ADDR_W-`TAK_LOAD_BANK_LSB-1:0] BANK_LIMIT = NUM_BANKS[ADDR_W-`TAK_LOAD_BANK_LSB-1:0];
  localparam [9:0] PATTERN_LIMIT = BANK_PATTERNS[9:0];

  reg [1:0] state_reg;
  reg [7:0] target_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [15:0] remaining_reg;
  reg [4:0] beat_reg;
  reg [2*`TAK_LOAD_W-1:0] pattern_low_reg;

  wire beat = s_load_tvalid && s_load_tready;
  wire [7:0] header_target = s_load_tdata[`TAK_LH_TARGET];
  wire [15:0] header_addr = s_load_tdata[`TAK_LH_ADDR];
  wire [15:0] header_count = s_load_tdata[`TAK_LH_COUNT];

  assign s_load_tready = allow && rst_n;
  assign open = (state_reg != ST_HEADER);

  // Beats per entry
  reg [4:0] last_beat;
  always @(*) begin
    case (target_reg)
      `TAK_LT_PATTERN: last_beat = 5'd2;
      `TAK_LT_CONST:   last_beat = 5'd23;
      default:         last_beat = 5'd0;
    endcase
  end

  wire header_target_ok = (header_target == `TAK_LT_PATTERN) || (header_target == `TAK_LT_MODULE) ||
      (header_target == `TAK_LT_SECTOR) || (header_target == `TAK_LT_CONST);

  // Address holes
  wire [ADDR_W-`TAK_LOAD_BANK_LSB-1:0] bank_index = addr_reg[ADDR_W-1:`TAK_LOAD_BANK_LSB];
  wire [`TAK_LOAD_BANK_LSB-1:0] bank_offset = addr_reg[`TAK_LOAD_BANK_LSB-1:0];
  reg hole;
  always @(*) begin
    case (target_reg)
      `TAK_LT_PATTERN: hole = (bank_index >= BANK_LIMIT) || ({1'b0, bank_offset} >= PATTERN_LIMIT);
      `TAK_LT_MODULE:  hole = (addr_reg >= MODULE_ENTRIES);
      `TAK_LT_SECTOR:  hole = (addr_reg >= SECTOR_ENTRIES);
      default:         hole = (addr_reg >= CONST_ENTRIES);
    endcase
  end

  wire entry_beat = beat && (state_reg == ST_DATA);
  wire entry_done = entry_beat && (beat_reg == last_beat);
  wire packet_done = entry_done && (remaining_reg == 16'd1);

  // Packet state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_HEADER;
      target_reg    <= 8'd0;
      addr_reg      <= {ADDR_W{1'b0}};
      remaining_reg <= 16'd0;
      beat_reg      <= 5'd0;
      flag_hole     <= 1'b0;
      flag_format   <= 1'b0;
    end else begin
      flag_hole   <= 1'b0;
      flag_format <= 1'b0;
      case (state_reg)
        ST_HEADER: begin
          if (beat) begin
            target_reg    <= header_target;
            addr_reg      <= header_addr;
            remaining_reg <= header_count;
            beat_reg      <= 5'd0;
            if (!header_target_ok) begin
              flag_format <= 1'b1;
              state_reg   <= s_load_tlast ? ST_HEADER : ST_DRAIN;
            end else if (s_load_tlast) begin
              flag_format <= (header_count != 16'd0);
            end else if (header_count == 16'd0) begin
              flag_format <= 1'b1;
              state_reg   <= ST_DRAIN;
            end else begin
              state_reg <= ST_DATA;
            end
          end
        end
        ST_DATA: begin
          if (beat) begin
            if (entry_done) begin
              beat_reg      <= 5'd0;
              addr_reg      <= addr_reg + 1'b1;
              remaining_reg <= remaining_reg - 1'b1;
              flag_hole     <= hole;
            end else begin
              beat_reg <= beat_reg + 1'b1;
            end
            if (packet_done) begin
              flag_format <= !s_load_tlast;
              state_reg   <= s_load_tlast ? ST_HEADER : ST_DRAIN;
            end else if (s_load_tlast) begin
              flag_format <= 1'b1;
              state_reg   <= ST_HEADER;
            end
          end
        end
        default: begin
          if (beat && s_load_tlast) begin
            state_reg <= ST_HEADER;
          end
        end
      endcase
    end
  end

  // Pattern assembly
  always @(posedge clk) begin
    if (entry_beat && (target_reg == `TAK_LT_PATTERN)) begin
      if (beat_reg == 5'd0) begin
        pattern_low_reg[`TAK_LOAD_W-1:0] <= s_load_tdata;
      end
      if (beat_reg == 5'd1) begin
        pattern_low_reg[2*`TAK_LOAD_W-1:`TAK_LOAD_W] <= s_load_tdata;
      end
    end
  end

  // Table writes
  wire write_ok = entry_done && !hole;
  always @(posedge clk) begin
    if (!rst_n) begin
      pat_wr_en <= 1'b0;
      mt_wr_en  <= 1'b0;
      sec_wr_en <= 1'b0;
      cst_wr_en <= 1'b0;
    end else begin
      pat_wr_en <= write_ok && (target_reg == `TAK_LT_PATTERN);
      mt_wr_en  <= write_ok && (target_reg == `TAK_LT_MODULE);
      sec_wr_en <= write_ok && (target_reg == `TAK_LT_SECTOR);
      cst_wr_en <= entry_beat && !hole && (target_reg == `TAK_LT_CONST);
    end
  end

  always @(posedge clk) begin
    pat_wr_addr <= addr_reg[`TAK_ROAD_W-1:0];
    pat_wr_data <= {s_load_tdata[`TAK_LP_HIGH], pattern_low_reg};
    mt_wr_addr  <= addr_reg[`TAK_MT_ADDR_W-1:0];
    mt_wr_data  <= s_load_tdata[`TAK_MT_W-1:0];
    sec_wr_addr <= addr_reg[`TAK_ROAD_W-1:0];
    sec_wr_data <= s_load_tdata[`TAK_SECTOR_W-1:0];
    cst_wr_addr <= addr_reg[`TAK_SECTOR_W-1:0];
    cst_wr_word <= beat_reg;
    cst_wr_data <= s_load_tdata;
  end

endmodule
