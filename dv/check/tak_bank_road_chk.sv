// Roads of bank and penc against a reference of the matching rule, per context.
// The reference sees only the SM stream, the pattern writes and the outputs of tak_penc:
// the PE stream, the check-pattern roads and the release pulses.
`include "tak_defs.vh"

module tak_bank_road_chk #(
    parameter int NUM_BANKS     = 1,
    parameter int BANK_PATTERNS = 16,
    // Take each context's fired set from given_fired, and expect pattern p's bitmap to be p
    parameter bit GIVEN_FIRED   = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dp_flush,
    input logic                             sm_valid,
    input logic [          `TAK_KIND_W-1:0] sm_kind,
    input logic [          `TAK_LAYERS-1:0] sm_lane_valid,
    input logic [`TAK_LAYERS*`TAK_SL_W-1:0] sm_data,
    input logic                             pat_wr_en,
    input logic [          `TAK_ROAD_W-1:0] pat_wr_addr,
    input logic [       `TAK_PATTERN_W-1:0] pat_wr_data,
    input logic                             pe_valid,
    input logic                             pe_ready,
    input logic [          `TAK_KIND_W-1:0] pe_kind,
    input logic [     `TAK_ROAD_ITEM_W-1:0] pe_data,
    input logic [                      1:0] ctx_release,
    input logic                             chk_valid,
    input logic [          `TAK_ROAD_W-1:0] chk_road,
    input logic                             chk_done,
    input logic [                      1:0] chk_release,
    input logic [ 2*NUM_BANKS*BANK_PATTERNS-1:0] given_fired
);

  localparam int PATTERNS = NUM_BANKS * BANK_PATTERNS;

  // Patterns and the match bits of both contexts
  logic [`TAK_PATTERN_W-1:0] word_reg   [PATTERNS];
  logic [      PATTERNS-1:0] enable_reg;
  logic [   `TAK_LAYERS-1:0] match_reg  [       2] [PATTERNS];
  logic [   `TAK_DESC_W-1:0] desc_reg   [       2];
  logic                      load_ctx_reg;

  // Readout: the context PE reads next, and the check context
  logic                      out_ctx_reg;
  logic                      out_open_reg;
  logic [               1:0] release_due_reg;
  logic                      check_ctx_reg;
  logic                      check_open_reg;
  logic [      PATTERNS-1:0] taken_reg;
  logic                      any_road_reg;
  logic [   `TAK_ROAD_W-1:0] last_road_reg;

  function automatic int slot(logic [`TAK_ROAD_W-1:0] road);
    return int'(road[`TAK_ROAD_W-1:9]) * BANK_PATTERNS + int'(road[8:0]);
  endfunction

  function automatic logic in_build(logic [`TAK_ROAD_W-1:0] road);
    return (int'(road[`TAK_ROAD_W-1:9]) < NUM_BANKS) && (int'(road[8:0]) < BANK_PATTERNS);
  endfunction

  function automatic logic lane_hit(logic [17:0] word, logic [15:0] ss, logic [1:0] dcw);
    logic [1:0] width_mask;
    width_mask = (dcw == 2'd0) ? 2'b00 : (dcw == 2'd1) ? 2'b01 : 2'b11;
    return ((ss ^ word[15:0]) & ~{14'd0, word[17:16] & width_mask}) == 16'd0;
  endfunction

  wire sm_hdr = sm_valid && (sm_kind == `TAK_K_HDR);
  wire sm_hit = sm_valid && (sm_kind == `TAK_K_DATA);
  wire [`TAK_DESC_W-1:0] load_desc = desc_reg[load_ctx_reg];
  wire [15:0] load_dcw = load_desc[`TAK_D_DCW];
  wire hdr_check = sm_data[`TAK_D_CHECK];

  // Fired set of a context under its own descriptor
  logic [PATTERNS-1:0] fired[2];
  logic [`TAK_LAYERS-1:0] bitmap[2][PATTERNS];
  logic [13:0] fired_count[2];
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [`TAK_LAYERS-1:0] active;
      logic [3:0] threshold;
      active = desc_reg[c][`TAK_D_EIGHT] ? 8'hFF : 8'h3F;
      threshold = (desc_reg[c][`TAK_D_THRESHOLD] == 4'd0) ? 4'd1 : desc_reg[c][`TAK_D_THRESHOLD];
      fired_count[c] = '0;
      for (int p = 0; p < PATTERNS; p++) begin
        logic [3:0] count;
        bitmap[c][p] = match_reg[c][p] & active;
        count = '0;
        for (int l = 0; l < `TAK_LAYERS; l++) count = count + 4'(bitmap[c][p][l]);
        fired[c][p] = enable_reg[p] && (count >= threshold) &&
            ((desc_reg[c][`TAK_D_REQUIRED] & active & ~bitmap[c][p]) == 8'd0);
        if (GIVEN_FIRED) begin
          fired[c][p]  = given_fired[c*PATTERNS+p];
          bitmap[c][p] = 8'(p);
        end
        fired_count[c] = fired_count[c] + 14'(fired[c][p]);
      end
    end
  end

  // Reference of the bank
  always_ff @(posedge clk) begin
    if (pat_wr_en && in_build(pat_wr_addr)) word_reg[slot(pat_wr_addr)] <= pat_wr_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_reg <= '0;
    else if (pat_wr_en && in_build(pat_wr_addr)) enable_reg[slot(pat_wr_addr)] <= |pat_wr_data;
  end

  always_ff @(posedge clk) begin
    if (sm_hdr) begin
      desc_reg[sm_data[`TAK_D_CTX]] <= sm_data[`TAK_DESC_W-1:0];
      for (int p = 0; p < PATTERNS; p++) match_reg[sm_data[`TAK_D_CTX]][p] <= '0;
    end
    if (sm_hit) begin
      for (int p = 0; p < PATTERNS; p++) begin
        for (int l = 0; l < `TAK_LAYERS; l++) begin
          if (sm_lane_valid[l] && lane_hit(
                  word_reg[p][18*l+:18], sm_data[32*l+16+:16], load_dcw[2*l+:2]
              ))
            match_reg[load_ctx_reg][p][l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) load_ctx_reg <= 1'b0;
    else if (sm_hdr) load_ctx_reg <= sm_data[`TAK_D_CTX];
  end

  // Reference of the readout
  wire pe_take = pe_valid && pe_ready;
  wire hdr_take = pe_take && (pe_kind == `TAK_K_HDR);
  wire road_take = pe_take && (pe_kind == `TAK_K_DATA);
  wire trl_take = pe_take && (pe_kind == `TAK_K_TRL);
  wire [`TAK_ROAD_W-1:0] road = pe_data[`TAK_RI_ROAD];
  wire check_start = sm_hdr && hdr_check && rst_n && !dp_flush;
  wire road_ctx = check_open_reg ? check_ctx_reg : out_ctx_reg;
  wire [`TAK_ROAD_W-1:0] any_road = check_open_reg ? chk_road : road;
  wire any_road_take = check_open_reg ? chk_valid : road_take;

  always_ff @(posedge clk) begin
    if (!rst_n || dp_flush) begin
      out_ctx_reg     <= 1'b0;
      out_open_reg    <= 1'b0;
      release_due_reg <= 2'b00;
      check_open_reg  <= 1'b0;
      taken_reg       <= '0;
      any_road_reg    <= 1'b0;
    end else begin
      if (check_start) begin
        check_open_reg <= 1'b1;
        check_ctx_reg  <= sm_data[`TAK_D_CTX];
        taken_reg      <= '0;
        any_road_reg   <= 1'b0;
      end
      if (hdr_take) begin
        out_open_reg <= 1'b1;
        taken_reg    <= '0;
        any_road_reg <= 1'b0;
      end
      if (any_road_take && in_build(any_road)) begin
        taken_reg[slot(any_road)] <= 1'b1;
        any_road_reg <= 1'b1;
        last_road_reg <= any_road;
      end
      if (trl_take) begin
        out_open_reg <= 1'b0;
        out_ctx_reg  <= !out_ctx_reg;
      end
      if (chk_done) check_open_reg <= 1'b0;
      release_due_reg <= (release_due_reg & ~ctx_release) |
          ({2{trl_take}} & {out_ctx_reg, !out_ctx_reg});
    end
  end

  // Properties
  wire road_fresh = in_build(any_road) && !taken_reg[slot(any_road)];
  wire road_fired = in_build(any_road) && fired[road_ctx][slot(any_road)];
  wire road_bitmap = check_open_reg || (pe_data[`TAK_RI_BITMAP] == bitmap[road_ctx][slot(road)]);
  wire road_ascending = !any_road_reg || (any_road > last_road_reg);
  wire road_framed = check_open_reg ? !road_take : out_open_reg && !chk_valid;
  wire all_read = taken_reg == fired[road_ctx];
  wire trl_count = pe_data[`TAK_T_ROADS_FIRED] == fired_count[out_ctx_reg][12:0];
  wire trl_framed = out_open_reg && !check_open_reg;
  wire hdr_right = !out_open_reg && !check_open_reg &&
      (pe_data[`TAK_DESC_W-1:0] == desc_reg[out_ctx_reg]) && (pe_data[`TAK_D_CTX] == out_ctx_reg);
  wire release_due = (ctx_release & ~release_due_reg) == 2'b00;
  wire check_done_right = check_open_reg && (chk_release == {check_ctx_reg, !check_ctx_reg});
  wire check_quiet = check_open_reg || (!chk_valid && !chk_done && chk_release == 2'b00);

  // verilog_format: off
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      // Order, framing and release
      if (any_road_take) assert (road_fresh && road_ascending && road_framed);
      if (trl_take) assert (trl_framed);
      if (hdr_take) assert (hdr_right);
      assert (release_due);
      if (chk_done) assert (check_done_right);
      assert (check_quiet);
      // The roads are exactly the fired patterns
      if (any_road_take) assert (road_fired && road_bitmap);
      if (trl_take) assert (all_read && trl_count);
      if (chk_done) assert (all_read);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  a_road_once : assert property (any_road_take |-> road_fresh);
  a_road_fired : assert property (any_road_take |-> road_fired);
  a_road_bitmap : assert property (any_road_take |-> road_bitmap);
  a_road_order : assert property (any_road_take |-> road_ascending);
  a_road_framed : assert property (any_road_take |-> road_framed);
  a_all_read : assert property (trl_take |-> trl_framed && all_read && trl_count);
  a_hdr : assert property (hdr_take |-> hdr_right);
  a_release_due : assert property (release_due);
  a_check_done : assert property (chk_done |-> check_done_right && all_read);
  a_check_quiet : assert property (check_quiet);
`endif
// verilog_format: on

endmodule
