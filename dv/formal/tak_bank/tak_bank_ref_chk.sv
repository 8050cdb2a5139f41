// End-to-end road check of bank and penc against a small reference of the matching rule.
// Properties are immediate assertions for SymbiYosys and concurrent ones for Verilator.
`include "tak_defs.vh"

module tak_bank_ref_chk #(
    parameter int NUM_BANKS     = 1,
    parameter int BANK_PATTERNS = 16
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
    input logic [     `TAK_ROAD_ITEM_W-1:0] pe_data
);

  localparam int PATTERNS = NUM_BANKS * BANK_PATTERNS;

  // Reference patterns and per-context match bits
  logic [`TAK_PATTERN_W-1:0] word_reg      [PATTERNS];
  logic [      PATTERNS-1:0] enable_reg;
  logic [   `TAK_LAYERS-1:0] match_reg     [       2] [PATTERNS];
  logic [   `TAK_DESC_W-1:0] desc_reg      [       2];
  logic                      load_ctx_reg;
  logic                      out_ctx_reg;
  logic                      out_open_reg;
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
  wire [`TAK_DESC_W-1:0] load_desc = desc_reg[load_ctx_reg];
  wire [15:0] load_dcw = load_desc[`TAK_D_DCW];
  wire sm_hit = sm_valid && (sm_kind == `TAK_K_DATA);
  wire pe_take = pe_valid && pe_ready;
  wire [`TAK_DESC_W-1:0] out_desc = desc_reg[out_ctx_reg];
  wire [`TAK_LAYERS-1:0] active = out_desc[`TAK_D_EIGHT] ? 8'hFF : 8'h3F;
  wire [3:0] threshold = (out_desc[`TAK_D_THRESHOLD] == 4'd0) ? 4'd1 : out_desc[`TAK_D_THRESHOLD];

  // Fired set and bitmaps of the context being read out
  logic [PATTERNS-1:0] fired;
  logic [`TAK_LAYERS-1:0] bitmap[PATTERNS];
  logic [13:0] fired_count;
  always_comb begin
    fired_count = '0;
    for (int p = 0; p < PATTERNS; p++) begin
      logic [3:0] count;
      bitmap[p] = match_reg[out_ctx_reg][p] & active;
      count = '0;
      for (int l = 0; l < `TAK_LAYERS; l++) count = count + 4'(bitmap[p][l]);
      fired[p] = enable_reg[p] && (count >= threshold) &&
          ((out_desc[`TAK_D_REQUIRED] & active & ~bitmap[p]) == 8'd0);
      fired_count = fired_count + 14'(fired[p]);
    end
  end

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
    if (!rst_n || dp_flush) begin
      load_ctx_reg <= 1'b0;
      out_ctx_reg  <= 1'b0;
      out_open_reg <= 1'b0;
      taken_reg    <= '0;
      any_road_reg <= 1'b0;
    end else begin
      if (sm_hdr) load_ctx_reg <= sm_data[`TAK_D_CTX];
      if (pe_take && pe_kind == `TAK_K_HDR) begin
        out_open_reg <= 1'b1;
        taken_reg    <= '0;
        any_road_reg <= 1'b0;
      end
      if (pe_take && pe_kind == `TAK_K_DATA && in_build(pe_data[`TAK_RI_ROAD])) begin
        taken_reg[slot(pe_data[`TAK_RI_ROAD])] <= 1'b1;
        any_road_reg <= 1'b1;
        last_road_reg <= pe_data[`TAK_RI_ROAD];
      end
      if (pe_take && pe_kind == `TAK_K_TRL) begin
        out_open_reg <= 1'b0;
        out_ctx_reg  <= !out_ctx_reg;
      end
    end
  end

  // Properties
  wire road_take = pe_take && (pe_kind == `TAK_K_DATA);
  wire [`TAK_ROAD_W-1:0] road = pe_data[`TAK_RI_ROAD];
  wire road_known = in_build(road);
  wire road_fresh = road_known && !taken_reg[slot(road)];
  wire road_fired = road_known && fired[slot(
      road
  )] && (pe_data[`TAK_RI_BITMAP] == bitmap[slot(
      road
  )]);
  wire road_ascending = !any_road_reg || (road > last_road_reg);
  wire trl_take = pe_take && (pe_kind == `TAK_K_TRL);
  wire all_read = (taken_reg == fired) && (pe_data[`TAK_T_ROADS_FIRED] == fired_count[12:0]);
  wire hdr_take = pe_take && (pe_kind == `TAK_K_HDR);
  wire hdr_right = (pe_data[`TAK_DESC_W-1:0] == out_desc) && !out_open_reg &&
      (pe_data[`TAK_D_CTX] == out_ctx_reg);

  // verilog_format: off
`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n && !dp_flush) begin
      if (road_take) begin
        assert (road_fresh);
        assert (road_fired);
        assert (road_ascending);
        assert (out_open_reg);
      end
      if (trl_take) assert (all_read && out_open_reg);
      if (hdr_take) assert (hdr_right);
      cover (trl_take && any_road_reg);
      cover (trl_take && any_road_reg && out_ctx_reg);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || dp_flush);

  a_road_once : assert property (road_take |-> road_fresh);
  a_road_fired : assert property (road_take |-> road_fired);
  a_road_order : assert property (road_take |-> road_ascending && out_open_reg);
  a_all_read : assert property (trl_take |-> all_read && out_open_reg);
  a_hdr_ctx : assert property (hdr_take |-> hdr_right);
  c_first_ctx : cover property (trl_take && any_road_reg);
  c_second_ctx : cover property (trl_take && any_road_reg && out_ctx_reg);
`endif
// verilog_format: on

endmodule
