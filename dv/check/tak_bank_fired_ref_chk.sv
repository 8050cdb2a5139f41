// Fired flops of bank 0's only group at each leaf load against the matching rule at the bank input
`include "tak_defs.vh"

module tak_bank_fired_ref_chk #(
    parameter int WIDTH = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dp_flush,
    // Bank input
    input logic                             sm_valid,
    input logic [          `TAK_KIND_W-1:0] sm_kind,
    input logic [          `TAK_LAYERS-1:0] sm_lane_valid,
    input logic [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input logic                             pat_wr_en,
    input logic [          `TAK_ROAD_W-1:0] pat_wr_addr,
    input logic [       `TAK_PATTERN_W-1:0] pat_wr_data,
    // Readout context of tak_penc
    input logic                             rd_ctx,
    input logic [                      1:0] ctx_read,
    // Group
    input logic                             leaf_load,
    input logic                             leaf_take,
    input logic [                WIDTH-1:0] cand_onehot,
    input logic [                WIDTH-1:0] fired,
    input logic [                WIDTH-1:0] avail,
    input logic [  WIDTH*`TAK_BITMAP_W-1:0] bitmaps
);

  // Patterns and the match bits of both contexts
  // The words start at zero, in the proof and from a random start in simulation, because the
  // harness's narrow-word lemma reads every word, written or not
  logic [`TAK_PATTERN_W-1:0] word_reg     [WIDTH] = '{default: '0};
  logic [         WIDTH-1:0] enable_reg;
  logic [   `TAK_LAYERS-1:0] match_reg    [    2] [WIDTH];
  logic                      load_ctx_reg;

  // Modes of each context's event
  logic [              15:0] dcw_reg      [    2];
  logic [               1:0] eight_reg;
  logic [               3:0] threshold_reg[    2];
  logic [   `TAK_LAYERS-1:0] required_reg [    2];

  // Event state per context since its init, and the readout after a load
  logic [               1:0] known_reg;
  logic [               1:0] ended_reg;
  logic                      reading_reg;
  logic                      read_ctx_reg;
  logic [         WIDTH-1:0] taken_reg;

  function automatic logic lane_hit(logic [17:0] word, logic [15:0] ss, logic [1:0] dcw);
    logic [1:0] width_mask;
    width_mask = (dcw == 2'd0) ? 2'b00 : (dcw == 2'd1) ? 2'b01 : 2'b11;
    return ((ss ^ word[15:0]) & ~{14'd0, word[17:16] & width_mask}) == 16'd0;
  endfunction

  wire sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire sm_hit = sm_valid && (sm_kind == `TAK_K_DATA);
  wire sm_trl = sm_valid && (sm_kind == `TAK_K_TRL);
  wire hdr_ctx = sm_data[`TAK_D_CTX];
  wire wr_in_group = pat_wr_en && (pat_wr_addr[`TAK_ROAD_W-1:$clog2(WIDTH)] == '0);

  // Matching rule of each context under its own modes
  logic [WIDTH-1:0] expected[2];
  logic [`TAK_LAYERS-1:0] expected_bitmap[2][WIDTH];
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [`TAK_LAYERS-1:0] active;
      logic [3:0] threshold;
      active = eight_reg[c] ? 8'hFF : 8'h3F;
      threshold = (threshold_reg[c] == 4'd0) ? 4'd1 : threshold_reg[c];
      for (int p = 0; p < WIDTH; p++) begin
        logic [3:0] count;
        expected_bitmap[c][p] = match_reg[c][p] & active;
        count = '0;
        for (int l = 0; l < `TAK_LAYERS; l++) count = count + 4'(expected_bitmap[c][p][l]);
        expected[c][p] = enable_reg[p] && (count >= threshold) &&
            ((required_reg[c] & active & ~expected_bitmap[c][p]) == 8'd0);
      end
    end
  end

  // Pattern writes
  always_ff @(posedge clk) begin
    if (wr_in_group) word_reg[pat_wr_addr[$clog2(WIDTH)-1:0]] <= pat_wr_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_reg <= '0;
    else if (wr_in_group) enable_reg[pat_wr_addr[$clog2(WIDTH)-1:0]] <= |pat_wr_data;
  end

  // Headers, hits and trailers
  always_ff @(posedge clk) begin
    if (sm_hdr) begin
      dcw_reg[hdr_ctx]       <= sm_data[`TAK_D_DCW];
      eight_reg[hdr_ctx]     <= sm_data[`TAK_D_EIGHT];
      threshold_reg[hdr_ctx] <= sm_data[`TAK_D_THRESHOLD];
      required_reg[hdr_ctx]  <= sm_data[`TAK_D_REQUIRED];
      for (int p = 0; p < WIDTH; p++) match_reg[hdr_ctx][p] <= '0;
    end
    if (sm_hit) begin
      for (int p = 0; p < WIDTH; p++) begin
        for (int l = 0; l < `TAK_LAYERS; l++) begin
          if (sm_lane_valid[l] && lane_hit(
                  word_reg[p][18*l+:18], sm_data[32*l+16+:16], dcw_reg[load_ctx_reg][2*l+:2]
              ))
            match_reg[load_ctx_reg][p][l] <= 1'b1;
        end
      end
    end
  end

  // A flush or a port reset drops the items in the tree, so the contexts are known again
  // only from their next init
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      load_ctx_reg <= 1'b0;
      known_reg    <= 2'b00;
      ended_reg    <= 2'b00;
    end else begin
      if (sm_hdr) begin
        load_ctx_reg       <= hdr_ctx;
        known_reg[hdr_ctx] <= 1'b1;
        ended_reg[hdr_ctx] <= 1'b0;
      end
      if (sm_trl) ended_reg[load_ctx_reg] <= 1'b1;
    end
  end

  // Readout from the load to the trailer
  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      reading_reg <= 1'b0;
    end else if (leaf_load) begin
      reading_reg  <= 1'b1;
      read_ctx_reg <= rd_ctx;
      taken_reg    <= '0;
    end else begin
      if (leaf_take) taken_reg <= taken_reg | cand_onehot;
      if (ctx_read != 2'b00) reading_reg <= 1'b0;
    end
  end

  logic bitmaps_right;
  always_comb begin
    bitmaps_right = 1'b1;
    for (int p = 0; p < WIDTH; p++)
    if (expected[rd_ctx][p] && bitmaps[p*`TAK_BITMAP_W+:`TAK_BITMAP_W] != expected_bitmap[rd_ctx][p])
      bitmaps_right = 1'b0;
  end

  wire load_event_done = known_reg[rd_ctx] && ended_reg[rd_ctx];
  wire load_fired = (fired == expected[rd_ctx]) && (avail == expected[rd_ctx]) && bitmaps_right;
  wire read_ctx_kept = rd_ctx == read_ctx_reg;
  wire read_fired = (fired == expected[rd_ctx]) && (avail == (expected[rd_ctx] & ~taken_reg)) &&
      bitmaps_right;

  // verilog_format: off
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      if (leaf_load) assert (load_event_done && load_fired);
      if (reading_reg && !leaf_load) assert (read_ctx_kept && read_fired);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  a_load_event_done : assert property (leaf_load |-> load_event_done);
  a_load_fired : assert property (leaf_load |-> load_fired);
  a_read_ctx_kept : assert property (reading_reg && !leaf_load |-> read_ctx_kept);
  a_read_fired : assert property (reading_reg && !leaf_load |-> read_fired);
`endif
// verilog_format: on

endmodule
