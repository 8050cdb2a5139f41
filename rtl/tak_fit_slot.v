// Combination slot of the fitter
//
// One combination enters every cycle as the column products of its hits and leaves 21 cycles
// later as parameters, chi-square and restored coordinate, rounded and saturated at the same
// points as the C reference model. The slot is a plain pipeline without stalls or
// valid bits: the rows are summed, the residual rows rounded, the missing coordinate of a
// majority fit restored through the stored reciprocal, every row corrected by it, and the
// results rounded. Every multiplier is split into partial products and a sum in the next stage.
`include "tak_defs.vh"

module tak_fit_slot (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    // column products, layer l row r at [(8l+r)*34 +: 34], zero for an absent layer
    input  wire [`TAK_LAYERS*`TAK_ROWS*(`TAK_CONST_W+`TAK_COORD_W)-1:0] prod_s2,
    input  wire [                         `TAK_RES_ROWS*`TAK_EXP_W-1:0] res_shift_s5,
    input  wire [                       `TAK_RES_ROWS*`TAK_CONST_W-1:0] res_offset_s6,
    input  wire [                       `TAK_RES_ROWS*`TAK_CONST_W-1:0] res_column_s7,
    input  wire [                                       `TAK_REC_W-1:0] recip_s10,
    input  wire [                                   `TAK_REC_EXP_W-1:0] recip_shift_s13,
    input  wire                                                         majority_s14,
    input  wire [                           `TAK_ROWS*`TAK_CONST_W-1:0] column_s15,
    input  wire [                         `TAK_RES_ROWS*`TAK_EXP_W-1:0] chi_shift_s18,
    input  wire [                       `TAK_PARAMS*(`TAK_EXP_W+1)-1:0] param_shift_s18,
    input  wire [                           `TAK_ROWS*`TAK_CONST_W-1:0] offset_s19,
    output wire [                         `TAK_PARAMS*`TAK_PARAM_W-1:0] param_s23,
    output wire [                                      `TAK_PARAMS-1:0] psat_s23,
    output wire [                                      `TAK_CHI2_W-1:0] chi2_s23,
    output wire                                                         chi2_sat_s23,
    output wire [                                     `TAK_COORD_W-1:0] restored_s23,
    output wire                                                         rest_sat_s23
);

  // Widths of the intermediate values, each exact for the full input range
  localparam CW = `TAK_CONST_W;  // constant, 18
  localparam XW = `TAK_COORD_W;  // coordinate, 16
  localparam PW = CW + XW;  // column product, 34
  localparam SUM1_W = PW + 1;
  localparam SUM2_W = PW + 2;
  localparam AW = PW + 3;  // row sum of eight products, 37
  localparam TW = 22;  // clamped shifted value before the final rounding step
  localparam RW = `TAK_RES_W;  // residual and parameter, 18
  localparam HALF_W = 9;  // split of an 18-bit factor
  localparam DPART_W = HALF_W + RW;  // C[j][m] times a residual, partial, 27
  localparam DPROD_W = CW + RW;  // 36
  localparam DW = DPROD_W + 2;  // d, 38
  localparam DLO_W = 19;  // d split for the reciprocal product
  localparam DHI_W = DW - DLO_W;
  localparam TPART_W = 28;  // 19 x 9 partials
  localparam TLO_W = DLO_W + `TAK_REC_W;  // 37
  localparam THI_W = DHI_W + `TAK_REC_W;  // 37
  localparam TFULL_W = DW + `TAK_REC_W;  // t, 56
  localparam T3_W = 25;  // clamped t / 2^(q-1)
  localparam XR_W = `TAK_REST_W;  // restored coordinate with fraction, 22
  localparam XLO_W = 11;  // x_rest split for the correction
  localparam XHI_W = XR_W - XLO_W;
  localparam QPART_W = HALF_W + XLO_W + 1;  // 9 x 11 partials, 21
  localparam CX_W = CW + XR_W;  // 40
  localparam BW = `TAK_ACC_W;  // corrected row, 42
  localparam SQPART_W = HALF_W + RW;  // 27
  localparam SQ_W = 2 * RW;  // 36
  localparam CHI_W = SQ_W + 1;
  localparam ROWS = `TAK_ROWS;
  localparam RES = `TAK_RES_ROWS;
  localparam PARAMS = `TAK_PARAMS;
  localparam SH_W = `TAK_EXP_W + 1;

  // Clamp a shifted 43-bit value to TW bits
  function [TW-1:0] clamp_tw;
    input [BW:0] value;
    begin
      if (value[BW:TW-1] == {(BW - TW + 2) {value[BW]}}) begin
        clamp_tw = value[TW-1:0];
      end else begin
        clamp_tw = {value[BW], {(TW - 1) {~value[BW]}}};
      end
    end
  endfunction

  // sat18(floor((t + 1) / 2) + offset), which is sat18(rhu(v, s) + offset) for t = 2v / 2^s
  function [RW-1:0] round_offset_sat;
    input [TW-1:0] value;
    input [CW-1:0] offset;
    reg [TW+1:0] sum;
    begin
      sum = {{2{value[TW-1]}}, value} + {{(TW + 2 - CW - 1) {offset[CW-1]}}, offset, 1'b1};
      if (sum[TW+1:RW] == {(TW + 2 - RW) {sum[TW+1]}}) begin
        round_offset_sat = sum[RW:1];
      end else begin
        round_offset_sat = {sum[TW+1], {(RW - 1) {~sum[TW+1]}}};
      end
    end
  endfunction

  // Whether round_offset_sat clamps
  function round_offset_clamps;
    input [TW-1:0] value;
    input [CW-1:0] offset;
    reg [TW+1:0] sum;
    begin
      sum = {{2{value[TW-1]}}, value} + {{(TW + 2 - CW - 1) {offset[CW-1]}}, offset, 1'b1};
      round_offset_clamps = (sum[TW+1:RW] != {(TW + 2 - RW) {sum[TW+1]}});
    end
  endfunction

  genvar r;
  genvar l;
  genvar j;
  genvar k;

  // Row sums, stages 2 to 5
  reg  [ SUM1_W-1:0] sum1_s3_reg  [0:ROWS*4-1];
  reg  [ SUM2_W-1:0] sum2_s4_reg  [0:ROWS*2-1];
  reg  [     AW-1:0] acc_s5_reg   [  0:ROWS-1];
  wire [ROWS*AW-1:0] acc_s5_flat;
  wire [ROWS*AW-1:0] acc_s17_flat;

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row_sum
      for (l = 0; l < 4; l = l + 1) begin : g_pair
        wire [PW-1:0] first = prod_s2[(8*(2*l)+r)*PW+:PW];
        wire [PW-1:0] second = prod_s2[(8*(2*l+1)+r)*PW+:PW];
        always @(posedge clk) begin
          sum1_s3_reg[4*r+l] <= {first[PW-1], first} + {second[PW-1], second};
        end
      end
      for (l = 0; l < 2; l = l + 1) begin : g_quad
        wire [SUM1_W-1:0] first = sum1_s3_reg[4*r+2*l];
        wire [SUM1_W-1:0] second = sum1_s3_reg[4*r+2*l+1];
        always @(posedge clk) begin
          sum2_s4_reg[2*r+l] <= {first[SUM1_W-1], first} + {second[SUM1_W-1], second};
        end
      end
      always @(posedge clk) begin
        acc_s5_reg[r] <= {sum2_s4_reg[2*r][SUM2_W-1], sum2_s4_reg[2*r]}
                       + {sum2_s4_reg[2*r+1][SUM2_W-1], sum2_s4_reg[2*r+1]};
      end
      assign acc_s5_flat[r*AW+:AW] = acc_s5_reg[r];
    end
  endgenerate

  // Row sums wait in a RAM until the correction in stage 17
  tak_fit_delay #(
      .WIDTH (ROWS * AW),
      .DELAY (12),
      .ADDR_W(4)
  ) u_acc_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(1'b1),
      .in_data (acc_s5_flat),
      .out_data(acc_s17_flat)
  );

  // Residuals for the restoration, stages 5 to 7
  reg [TW-1:0] res_t_s6_reg[0:RES-1];
  reg [RW-1:0] res_s7_reg  [0:RES-1];
  reg [RES-1:0] res_clamp_s7_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_res
      wire [BW:0] doubled = {{(BW - AW) {acc_s5_reg[j][AW-1]}}, acc_s5_reg[j], 1'b0};
      wire [`TAK_EXP_W-1:0] shift = res_shift_s5[j*`TAK_EXP_W+:`TAK_EXP_W];
      wire [BW:0] shifted = $signed(doubled) >>> shift;
      always @(posedge clk) begin
        res_t_s6_reg[j]     <= clamp_tw(shifted);
        res_s7_reg[j]       <= round_offset_sat(res_t_s6_reg[j], res_offset_s6[j*CW+:CW]);
        res_clamp_s7_reg[j] <= round_offset_clamps(res_t_s6_reg[j], res_offset_s6[j*CW+:CW]);
      end
    end
  endgenerate

  // A restoration from a clamped residual is flagged REST_SAT, stages 8 to 14
  reg res_clamp_pipe_reg[8:14];

  always @(posedge clk) begin
    res_clamp_pipe_reg[8] <= |res_clamp_s7_reg;
  end

  generate
    for (k = 9; k <= 14; k = k + 1) begin : g_res_clamp
      always @(posedge clk) begin
        res_clamp_pipe_reg[k] <= res_clamp_pipe_reg[k-1];
      end
    end
  endgenerate

  // d = sum of C[j][m] * s_j, stages 7 to 10
  reg [DPART_W-1:0] dlo_s8_reg  [0:RES-1];
  reg [DPART_W-1:0] dhi_s8_reg  [0:RES-1];
  reg [DPROD_W-1:0] dprod_s9_reg[0:RES-1];
  reg [     DW-1:0] d_s10_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_dot
      wire [CW-1:0] coefficient = res_column_s7[j*CW+:CW];
      wire signed [DPART_W-1:0] low_factor = {{(DPART_W - HALF_W) {1'b0}}, coefficient[HALF_W-1:0]};
      wire signed [DPART_W-1:0] high_factor = {
        {(DPART_W - HALF_W) {coefficient[CW-1]}}, coefficient[CW-1:HALF_W]
      };
      wire signed [DPART_W-1:0] residual = {{(DPART_W - RW) {res_s7_reg[j][RW-1]}}, res_s7_reg[j]};
      wire signed [DPART_W-1:0] low_part = low_factor * residual;
      wire signed [DPART_W-1:0] high_part = high_factor * residual;
      always @(posedge clk) begin
        dlo_s8_reg[j] <= low_part;
        dhi_s8_reg[j] <= high_part;
        dprod_s9_reg[j] <= {dhi_s8_reg[j], {HALF_W{1'b0}}}
                         + {{HALF_W{dlo_s8_reg[j][DPART_W-1]}}, dlo_s8_reg[j]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    d_s10_reg <= {{2{dprod_s9_reg[0][DPROD_W-1]}}, dprod_s9_reg[0]}
               + {{2{dprod_s9_reg[1][DPROD_W-1]}}, dprod_s9_reg[1]}
               + {{2{dprod_s9_reg[2][DPROD_W-1]}}, dprod_s9_reg[2]};
  end

  // t = d * R_m, stages 10 to 13
  reg [TPART_W-1:0] t_ll_s11_reg;
  reg [TPART_W-1:0] t_lh_s11_reg;
  reg [TPART_W-1:0] t_hl_s11_reg;
  reg [TPART_W-1:0] t_hh_s11_reg;
  reg [TLO_W-1:0] t_lo_s12_reg;
  reg [THI_W-1:0] t_hi_s12_reg;
  reg [TFULL_W-1:0] t_s13_reg;

  wire [TPART_W-1:0] d_lo_ext = {{(TPART_W - DLO_W) {1'b0}}, d_s10_reg[DLO_W-1:0]};
  wire [TPART_W-1:0] d_hi_ext = {{(TPART_W - DHI_W) {d_s10_reg[DW-1]}}, d_s10_reg[DW-1:DLO_W]};
  wire [TPART_W-1:0] r_lo_ext = {{(TPART_W - HALF_W) {1'b0}}, recip_s10[HALF_W-1:0]};
  wire [TPART_W-1:0] r_hi_ext = {{(TPART_W - HALF_W) {1'b0}}, recip_s10[`TAK_REC_W-1:HALF_W]};
  wire [TPART_W-1:0] t_ll = d_lo_ext * r_lo_ext;
  wire [TPART_W-1:0] t_lh = d_lo_ext * r_hi_ext;
  wire signed [TPART_W-1:0] t_hl = $signed(d_hi_ext) * $signed(r_lo_ext);
  wire signed [TPART_W-1:0] t_hh = $signed(d_hi_ext) * $signed(r_hi_ext);

  always @(posedge clk) begin
    t_ll_s11_reg <= t_ll;
    t_lh_s11_reg <= t_lh;
    t_hl_s11_reg <= t_hl;
    t_hh_s11_reg <= t_hh;
    t_lo_s12_reg <= {t_lh_s11_reg[TLO_W-HALF_W-1:0], {HALF_W{1'b0}}}
                  + {{(TLO_W - TPART_W) {1'b0}}, t_ll_s11_reg};
    t_hi_s12_reg <= {t_hh_s11_reg[THI_W-HALF_W-1:0], {HALF_W{1'b0}}}
                  + {{(THI_W - TPART_W) {t_hl_s11_reg[TPART_W-1]}}, t_hl_s11_reg};
    t_s13_reg <= {t_hi_s12_reg, {DLO_W{1'b0}}} + {{(TFULL_W - TLO_W) {1'b0}}, t_lo_s12_reg};
  end

  // Restored coordinate x_rest = sat22(-rhu(t, q_m)), stages 13 to 15
  reg [T3_W-1:0] t_round_s14_reg;
  reg [XR_W-1:0] x_rest_s15_reg;
  reg rest_sat_s15_reg;

  wire [TFULL_W:0] t_doubled = {t_s13_reg, 1'b0};
  wire [TFULL_W:0] t_shifted = $signed(t_doubled) >>> recip_shift_s13;
  wire [   T3_W-1:0] t_clamped =
      (t_shifted[TFULL_W:T3_W-1] == {(TFULL_W - T3_W + 2) {t_shifted[TFULL_W]}}) ?
      t_shifted[T3_W-1:0] : {t_shifted[TFULL_W], {(T3_W - 1) {~t_shifted[TFULL_W]}}};

  wire [T3_W:0] t_rounded = {t_round_s14_reg[T3_W-1], t_round_s14_reg} + 1'b1;
  wire [T3_W:0] x_negated = -{t_rounded[T3_W], t_rounded[T3_W:1]};
  wire x_fits = (x_negated[T3_W:XR_W-1] == {(T3_W - XR_W + 2) {x_negated[T3_W]}});
  wire [   XR_W-1:0] x_saturated =
      x_fits ? x_negated[XR_W-1:0] : {x_negated[T3_W], {(XR_W - 1) {~x_negated[T3_W]}}};

  always @(posedge clk) begin
    t_round_s14_reg  <= t_clamped;
    x_rest_s15_reg   <= majority_s14 ? x_saturated : {XR_W{1'b0}};
    rest_sat_s15_reg <= majority_s14 && (!x_fits || res_clamp_pipe_reg[14]);
  end

  // Rounded restored coordinate rne(x_rest, 4), stage 15
  localparam XQ_W = XR_W - `TAK_REST_FRAC;
  wire [XQ_W-1:0] x_quotient = x_rest_s15_reg[XR_W-1:`TAK_REST_FRAC];
  wire x_round_up = x_rest_s15_reg[`TAK_REST_FRAC-1]
                  & ((|x_rest_s15_reg[`TAK_REST_FRAC-2:0]) | x_quotient[0]);
  wire [XQ_W:0] x_nearest = {x_quotient[XQ_W-1], x_quotient} + {{XQ_W{1'b0}}, x_round_up};
  wire x_nearest_fits = (x_nearest[XQ_W:XW-1] == {(XQ_W - XW + 2) {x_nearest[XQ_W]}});

  // Restored coordinate travels with the slot to the output
  reg [XW-1:0] restored_pipe_reg[16:23];
  reg rest_sat_pipe_reg[16:23];

  always @(posedge clk) begin
    restored_pipe_reg[16] <= x_nearest_fits ? x_nearest[XW-1:0]
                                            : {x_nearest[XQ_W], {(XW - 1) {~x_nearest[XQ_W]}}};
    rest_sat_pipe_reg[16] <= rest_sat_s15_reg || !x_nearest_fits;
  end

  generate
    for (k = 17; k <= 23; k = k + 1) begin : g_rest_pipe
      always @(posedge clk) begin
        restored_pipe_reg[k] <= restored_pipe_reg[k-1];
        rest_sat_pipe_reg[k] <= rest_sat_pipe_reg[k-1];
      end
    end
  endgenerate

  // Corrected rows B_r = 16 A_r + C[r][m] * x_rest, stages 15 to 18. Both factors are split,
  // so each row takes four 9 x 11 partial products. The high x high product fits 20 bits.
  reg [QPART_W-1:0] cx_part_s16_reg[0:ROWS*3-1];
  reg [QPART_W-2:0] cx_hh_s16_reg[0:ROWS-1];
  reg [CX_W-1:0] cx_s17_reg[0:ROWS-1];
  reg [BW-1:0] b_s18_reg[0:ROWS-1];

  wire signed [QPART_W-1:0] x_lo_ext = {{(QPART_W - XLO_W) {1'b0}}, x_rest_s15_reg[XLO_W-1:0]};
  wire signed [QPART_W-1:0] x_hi_ext = {
    {(QPART_W - XHI_W) {x_rest_s15_reg[XR_W-1]}}, x_rest_s15_reg[XR_W-1:XLO_W]
  };

  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_correct
      wire [CW-1:0] coefficient = column_s15[r*CW+:CW];
      wire signed [QPART_W-1:0] c_lo_ext = {{(QPART_W - HALF_W) {1'b0}}, coefficient[HALF_W-1:0]};
      wire signed [QPART_W-1:0] c_hi_ext = {
        {(QPART_W - CW + HALF_W) {coefficient[CW-1]}}, coefficient[CW-1:HALF_W]
      };
      wire signed [QPART_W-1:0] part_ll = c_lo_ext * x_lo_ext;
      wire signed [QPART_W-1:0] part_lh = c_lo_ext * x_hi_ext;
      wire signed [QPART_W-1:0] part_hl = c_hi_ext * x_lo_ext;
      wire signed [QPART_W-2:0] c_hi_short = c_hi_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] x_hi_short = x_hi_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] part_hh = c_hi_short * x_hi_short;

      wire [QPART_W-1:0] ll = cx_part_s16_reg[3*r];
      wire [QPART_W-1:0] lh = cx_part_s16_reg[3*r+1];
      wire [QPART_W-1:0] hl = cx_part_s16_reg[3*r+2];
      wire [QPART_W-2:0] hh = cx_hh_s16_reg[r];
      wire [CX_W-1:0] ll_ext = {{(CX_W - QPART_W) {ll[QPART_W-1]}}, ll};
      wire [CX_W-1:0] lh_ext = {{(CX_W - QPART_W - XLO_W) {lh[QPART_W-1]}}, lh, {XLO_W{1'b0}}};
      wire [CX_W-1:0] hl_ext = {{(CX_W - QPART_W - HALF_W) {hl[QPART_W-1]}}, hl, {HALF_W{1'b0}}};
      wire [CX_W-1:0] hh_ext = {hh, {(HALF_W + XLO_W) {1'b0}}};
      wire [AW-1:0] acc = acc_s17_flat[r*AW+:AW];

      always @(posedge clk) begin
        cx_part_s16_reg[3*r] <= part_ll;
        cx_part_s16_reg[3*r+1] <= part_lh;
        cx_part_s16_reg[3*r+2] <= part_hl;
        cx_hh_s16_reg[r] <= part_hh;
        cx_s17_reg[r] <= ll_ext + lh_ext + hl_ext + hh_ext;
        b_s18_reg[r] <= {{(BW - AW - 4) {acc[AW-1]}}, acc, 4'b0000}
                      + {{(BW - CX_W) {cx_s17_reg[r][CX_W-1]}}, cx_s17_reg[r]};
      end
    end
  endgenerate

  // Final residuals s'_j, stages 18 to 20
  reg [TW-1:0] chi_t_s19_reg  [0:RES-1];
  reg [RW-1:0] chi_res_s20_reg[0:RES-1];

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_chi_res
      wire [BW:0] doubled = {b_s18_reg[j], 1'b0};
      wire [`TAK_EXP_W-1:0] shift = chi_shift_s18[j*`TAK_EXP_W+:`TAK_EXP_W];
      wire [BW:0] shifted = $signed(doubled) >>> shift;
      always @(posedge clk) begin
        chi_t_s19_reg[j]   <= clamp_tw(shifted);
        chi_res_s20_reg[j] <= round_offset_sat(chi_t_s19_reg[j], offset_s19[j*CW+:CW]);
      end
    end
  endgenerate

  // Parameters p_k = sat18(rne(B, e + 4) + O), stages 18 to 20
  reg [    TW-1:0] par_t_s19_reg     [0:PARAMS-1];
  reg              par_sticky_s19_reg[0:PARAMS-1];
  reg [    RW-1:0] par_s20_reg       [0:PARAMS-1];
  reg [PARAMS-1:0] psat_s20_reg;

  generate
    for (k = 0; k < PARAMS; k = k + 1) begin : g_param
      wire [BW:0] doubled = {b_s18_reg[RES+k], 1'b0};
      wire [SH_W-1:0] shift = param_shift_s18[k*SH_W+:SH_W];
      wire [BW:0] shifted = $signed(doubled) >>> shift;
      wire [BW:0] below = ~({(BW + 1) {1'b1}} << shift);
      wire [TW-1:0] value = par_t_s19_reg[k];
      wire [CW-1:0] offset = offset_s19[(RES+k)*CW+:CW];
      wire round_up = value[0] & (par_sticky_s19_reg[k] | value[1]);
      wire [TW:0] sum = {{2{value[TW-1]}}, value[TW-1:1]}
                      + {{(TW - CW + 1) {offset[CW-1]}}, offset}
                      + {{TW{1'b0}}, round_up};
      wire fits = (sum[TW:RW-1] == {(TW - RW + 2) {sum[TW]}});
      always @(posedge clk) begin
        par_t_s19_reg[k] <= clamp_tw(shifted);
        par_sticky_s19_reg[k] <= |(doubled & below);
        par_s20_reg[k] <= fits ? sum[RW-1:0] : {sum[TW], {(RW - 1) {~sum[TW]}}};
        psat_s20_reg[k] <= !fits;
      end
    end
  endgenerate

  // Parameters travel to the output
  reg [RW-1:0] par_pipe_reg[0:PARAMS*3-1];
  reg [PARAMS-1:0] psat_pipe_reg[21:23];

  generate
    for (k = 0; k < PARAMS; k = k + 1) begin : g_param_pipe
      always @(posedge clk) begin
        par_pipe_reg[3*k]   <= par_s20_reg[k];
        par_pipe_reg[3*k+1] <= par_pipe_reg[3*k];
        par_pipe_reg[3*k+2] <= par_pipe_reg[3*k+1];
      end
      assign param_s23[k*RW+:RW] = par_pipe_reg[3*k+2];
    end
  endgenerate

  always @(posedge clk) begin
    psat_pipe_reg[21] <= psat_s20_reg;
    psat_pipe_reg[22] <= psat_pipe_reg[21];
    psat_pipe_reg[23] <= psat_pipe_reg[22];
  end

  // Chi-square, stages 20 to 23
  reg [SQPART_W-1:0] sq_lo_s21_reg[0:RES-1];
  reg [SQPART_W-1:0] sq_hi_s21_reg[0:RES-1];
  reg [    SQ_W-1:0] sq_s22_reg   [0:RES-1];
  reg [   CHI_W-1:0] chi_s23_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_square
      wire [RW-1:0] residual = chi_res_s20_reg[j];
      wire signed [SQPART_W-1:0] residual_ext = {{(SQPART_W - RW) {residual[RW-1]}}, residual};
      wire signed [SQPART_W-1:0] low_ext = {{(SQPART_W - HALF_W) {1'b0}}, residual[HALF_W-1:0]};
      wire signed [SQPART_W-1:0] high_ext = {
        {(SQPART_W - HALF_W) {residual[RW-1]}}, residual[RW-1:HALF_W]
      };
      wire signed [SQPART_W-1:0] low_part = residual_ext * low_ext;
      wire signed [SQPART_W-1:0] high_part = residual_ext * high_ext;
      always @(posedge clk) begin
        sq_lo_s21_reg[j] <= low_part;
        sq_hi_s21_reg[j] <= high_part;
        sq_s22_reg[j] <= {sq_hi_s21_reg[j], {HALF_W{1'b0}}}
                       + {{HALF_W{sq_lo_s21_reg[j][SQPART_W-1]}}, sq_lo_s21_reg[j]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    chi_s23_reg <= {1'b0, sq_s22_reg[0]} + {1'b0, sq_s22_reg[1]} + {1'b0, sq_s22_reg[2]};
  end

  // Outputs
  assign chi2_sat_s23 = |chi_s23_reg[CHI_W-1:`TAK_CHI2_W];
  assign chi2_s23 = chi2_sat_s23 ? {`TAK_CHI2_W{1'b1}} : chi_s23_reg[`TAK_CHI2_W-1:0];
  assign psat_s23 = psat_pipe_reg[23];
  assign restored_s23 = restored_pipe_reg[23];
  assign rest_sat_s23 = rest_sat_pipe_reg[23];

endmodule
