// Combination slot of the fitter
//
// One combination enters every cycle as the column products of its hits and leaves 21 cycles
// later as parameters, chi-square and restored coordinate, rounded and saturated at the same
// points as the C reference model. The slot is a plain pipeline without stalls or
// valid bits: the rows are summed, the residual rows rounded, the missing coordinate of a
// majority fit restored through the stored reciprocal, every row corrected by it, and the
// results rounded. Every multiplier is split into partial products of at most 13 x 9 bits,
// which are summed in the next stage.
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
  localparam PP_W = 2 * HALF_W;  // 9 x 9 partial product, 18
  localparam DPROD_W = CW + RW;  // 36
  localparam DW = DPROD_W + 2;  // d, 38
  localparam DCHUNK_W = 13;  // d split in three for the reciprocal product
  localparam DTOP_W = DW - 2 * DCHUNK_W;  // 12
  localparam TPART_W = DCHUNK_W + HALF_W;  // 13 x 9 partials, 22
  localparam TROW_W = DCHUNK_W + `TAK_REC_W;  // one d chunk times R, 31
  localparam TFULL_W = DW + `TAK_REC_W;  // t, 56
  localparam T3_W = 25;  // clamped t / 2^(q-1)
  localparam XR_W = `TAK_REST_W;  // restored coordinate with fraction, 22
  localparam XLO_W = 11;  // x_rest split for the correction
  localparam XHI_W = XR_W - XLO_W;
  localparam QPART_W = HALF_W + XLO_W + 1;  // 9 x 11 partials, 21
  localparam CX_W = CW + XR_W;  // 40
  localparam BW = `TAK_ACC_W;  // corrected row, 42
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
  wire [ROWS*AW-1:0] acc_s16_flat;
  reg  [ROWS*AW-1:0] acc_s17_reg;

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

  // Row sums wait for the correction in a RAM and then one stage in flops. This RAM is large
  // enough to become a macro, whose clock-to-output time would eat into the add of stage 18.
  tak_fit_delay #(
      .WIDTH (ROWS * AW),
      .DELAY (11),
      .ADDR_W(4)
  ) u_acc_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(1'b1),
      .in_data (acc_s5_flat),
      .out_data(acc_s16_flat)
  );

  always @(posedge clk) begin
    acc_s17_reg <= acc_s16_flat;
  end

  // Residuals for the restoration, stages 5 to 7
  reg [TW-1:0] res_t_s6_reg[0:RES-1];
  reg [RW-1:0] res_s7_reg[0:RES-1];
  reg [RES-1:0] res_clamp_s7_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_res
      wire [BW:0] doubled = {{(BW - AW) {acc_s5_reg[j][AW-1]}}, acc_s5_reg[j], 1'b0};
      wire [`TAK_EXP_W-1:0] shift = res_shift_s5[j*`TAK_EXP_W+:`TAK_EXP_W];
      wire [BW:0] shifted = $signed(doubled) >>> shift;
      wire [TW-1:0] clamped = clamp_tw(shifted);
      wire [RW-1:0] rounded = round_offset_sat(res_t_s6_reg[j], res_offset_s6[j*CW+:CW]);
      wire clamps = round_offset_clamps(res_t_s6_reg[j], res_offset_s6[j*CW+:CW]);
      always @(posedge clk) begin
        res_t_s6_reg[j]     <= clamped;
        res_s7_reg[j]       <= rounded;
        res_clamp_s7_reg[j] <= clamps;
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

  // d = sum of C[j][m] * s_j, stages 7 to 10. Both factors are split into 9-bit halves. The
  // low x low part is unsigned and below 2^18, so it is joined to the high x high part without
  // an add.
  reg [PP_W-1:0] d_ll_s8_reg[0:RES-1];
  reg [PP_W-1:0] d_lh_s8_reg[0:RES-1];
  reg [PP_W-1:0] d_hl_s8_reg[0:RES-1];
  reg [PP_W-1:0] d_hh_s8_reg[0:RES-1];
  reg [DPROD_W-1:0] dprod_s9_reg[0:RES-1];
  reg [DW-1:0] d_s10_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_dot
      wire [CW-1:0] coefficient = res_column_s7[j*CW+:CW];
      wire [RW-1:0] residual = res_s7_reg[j];
      wire signed [PP_W-1:0] c_lo = {{(PP_W - HALF_W) {1'b0}}, coefficient[HALF_W-1:0]};
      wire signed [PP_W-1:0] c_hi = {
        {(PP_W - HALF_W) {coefficient[CW-1]}}, coefficient[CW-1:HALF_W]
      };
      wire signed [PP_W-1:0] s_lo = {{(PP_W - HALF_W) {1'b0}}, residual[HALF_W-1:0]};
      wire signed [PP_W-1:0] s_hi = {{(PP_W - HALF_W) {residual[RW-1]}}, residual[RW-1:HALF_W]};
      wire signed [PP_W-1:0] part_ll = c_lo * s_lo;
      wire signed [PP_W-1:0] part_lh = c_lo * s_hi;
      wire signed [PP_W-1:0] part_hl = c_hi * s_lo;
      wire signed [PP_W-1:0] part_hh = c_hi * s_hi;
      wire [PP_W-1:0] lh = d_lh_s8_reg[j];
      wire [PP_W-1:0] hl = d_hl_s8_reg[j];
      wire [DPROD_W-1:0] lh_ext = {{(DPROD_W - PP_W - HALF_W) {lh[PP_W-1]}}, lh, {HALF_W{1'b0}}};
      wire [DPROD_W-1:0] hl_ext = {{(DPROD_W - PP_W - HALF_W) {hl[PP_W-1]}}, hl, {HALF_W{1'b0}}};
      always @(posedge clk) begin
        d_ll_s8_reg[j]  <= part_ll;
        d_lh_s8_reg[j]  <= part_lh;
        d_hl_s8_reg[j]  <= part_hl;
        d_hh_s8_reg[j]  <= part_hh;
        dprod_s9_reg[j] <= {d_hh_s8_reg[j], d_ll_s8_reg[j]} + lh_ext + hl_ext;
      end
    end
  endgenerate

  always @(posedge clk) begin
    d_s10_reg <= {{2{dprod_s9_reg[0][DPROD_W-1]}}, dprod_s9_reg[0]}
               + {{2{dprod_s9_reg[1][DPROD_W-1]}}, dprod_s9_reg[1]}
               + {{2{dprod_s9_reg[2][DPROD_W-1]}}, dprod_s9_reg[2]};
  end

  // t = d * R_m, stages 10 to 13. d is cut into two unsigned 13-bit chunks and a signed
  // 12-bit top, R into two 9-bit halves.
  reg [TPART_W-1:0] t_lo_s11_reg [0:2];
  reg [TPART_W-1:0] t_hi_s11_reg [0:2];
  reg [ TROW_W-1:0] t_row_s12_reg[0:2];
  reg [TFULL_W-1:0] t_s13_reg;

  generate
    for (k = 0; k < 3; k = k + 1) begin : g_recip
      localparam TOP = (k == 2);
      localparam CHUNK_W = TOP ? DTOP_W : DCHUNK_W;
      wire [CHUNK_W-1:0] chunk = d_s10_reg[DCHUNK_W*k+:CHUNK_W];
      wire signed [TPART_W-1:0] chunk_ext = {
        {(TPART_W - CHUNK_W) {TOP ? chunk[CHUNK_W-1] : 1'b0}}, chunk
      };
      wire signed [TPART_W-1:0] r_lo = {{(TPART_W - HALF_W) {1'b0}}, recip_s10[HALF_W-1:0]};
      wire signed [TPART_W-1:0] r_hi = {
        {(TPART_W - HALF_W) {1'b0}}, recip_s10[`TAK_REC_W-1:HALF_W]
      };
      wire signed [TPART_W-1:0] part_lo = chunk_ext * r_lo;
      wire signed [TPART_W-1:0] part_hi = chunk_ext * r_hi;
      wire [TPART_W-1:0] lo = t_lo_s11_reg[k];
      wire [TPART_W-1:0] hi = t_hi_s11_reg[k];
      wire top_sign = TOP ? lo[TPART_W-1] : 1'b0;
      always @(posedge clk) begin
        t_lo_s11_reg[k]  <= part_lo;
        t_hi_s11_reg[k]  <= part_hi;
        t_row_s12_reg[k] <= {hi, {HALF_W{1'b0}}} + {{HALF_W{top_sign}}, lo};
      end
    end
  endgenerate

  wire [TFULL_W-1:0] t_row0 = {{(TFULL_W - TROW_W) {1'b0}}, t_row_s12_reg[0]};
  wire [TFULL_W-1:0] t_row1 = {
    {(TFULL_W - TROW_W - DCHUNK_W) {1'b0}}, t_row_s12_reg[1], {DCHUNK_W{1'b0}}
  };
  wire [TFULL_W-1:0] t_row2 = {t_row_s12_reg[2][TFULL_W-2*DCHUNK_W-1:0], {(2 * DCHUNK_W) {1'b0}}};

  always @(posedge clk) begin
    t_s13_reg <= t_row0 + t_row1 + t_row2;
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
  // so each row takes four 9 x 11 partial products. The high x high product fits 20 bits, and
  // the low x low one is unsigned and below 2^20, so the two are joined without an add.
  reg [QPART_W-1:0] cx_part_s16_reg[0:ROWS*2-1];
  reg [QPART_W-2:0] cx_ll_s16_reg[0:ROWS-1];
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
      wire signed [QPART_W-2:0] c_lo_short = c_lo_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] x_lo_short = x_lo_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] part_ll = c_lo_short * x_lo_short;
      wire signed [QPART_W-1:0] part_lh = c_lo_ext * x_hi_ext;
      wire signed [QPART_W-1:0] part_hl = c_hi_ext * x_lo_ext;
      wire signed [QPART_W-2:0] c_hi_short = c_hi_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] x_hi_short = x_hi_ext[QPART_W-2:0];
      wire signed [QPART_W-2:0] part_hh = c_hi_short * x_hi_short;

      wire [QPART_W-2:0] ll = cx_ll_s16_reg[r];
      wire [QPART_W-1:0] lh = cx_part_s16_reg[2*r];
      wire [QPART_W-1:0] hl = cx_part_s16_reg[2*r+1];
      wire [QPART_W-2:0] hh = cx_hh_s16_reg[r];
      wire [CX_W-1:0] lh_ext = {{(CX_W - QPART_W - XLO_W) {lh[QPART_W-1]}}, lh, {XLO_W{1'b0}}};
      wire [CX_W-1:0] hl_ext = {{(CX_W - QPART_W - HALF_W) {hl[QPART_W-1]}}, hl, {HALF_W{1'b0}}};
      wire [CX_W-1:0] outer = {hh, ll};
      wire [AW-1:0] acc = acc_s17_reg[r*AW+:AW];

      always @(posedge clk) begin
        cx_ll_s16_reg[r] <= part_ll;
        cx_part_s16_reg[2*r] <= part_lh;
        cx_part_s16_reg[2*r+1] <= part_hl;
        cx_hh_s16_reg[r] <= part_hh;
        cx_s17_reg[r] <= outer + lh_ext + hl_ext;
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
      wire [TW-1:0] clamped = clamp_tw(shifted);
      wire [RW-1:0] rounded = round_offset_sat(chi_t_s19_reg[j], offset_s19[j*CW+:CW]);
      always @(posedge clk) begin
        chi_t_s19_reg[j]   <= clamped;
        chi_res_s20_reg[j] <= rounded;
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
      wire [TW-1:0] clamped = clamp_tw(shifted);
      always @(posedge clk) begin
        par_t_s19_reg[k] <= clamped;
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

  // Chi-square, stages 20 to 23. Each residual is split into 9-bit halves, the cross
  // product is taken once and doubled by its shift.
  reg [PP_W-1:0] sq_ll_s21_reg[0:RES-1];
  reg [PP_W-1:0] sq_lh_s21_reg[0:RES-1];
  reg [PP_W-1:0] sq_hh_s21_reg[0:RES-1];
  reg [SQ_W-1:0] sq_s22_reg   [0:RES-1];
  reg [CHI_W-1:0] chi_s23_reg;

  generate
    for (j = 0; j < RES; j = j + 1) begin : g_square
      wire [RW-1:0] residual = chi_res_s20_reg[j];
      wire signed [PP_W-1:0] low = {{(PP_W - HALF_W) {1'b0}}, residual[HALF_W-1:0]};
      wire signed [PP_W-1:0] high = {{(PP_W - HALF_W) {residual[RW-1]}}, residual[RW-1:HALF_W]};
      wire signed [PP_W-1:0] part_ll = low * low;
      wire signed [PP_W-1:0] part_lh = low * high;
      wire signed [PP_W-1:0] part_hh = high * high;
      wire [PP_W-1:0] lh = sq_lh_s21_reg[j];
      always @(posedge clk) begin
        sq_ll_s21_reg[j] <= part_ll;
        sq_lh_s21_reg[j] <= part_lh;
        sq_hh_s21_reg[j] <= part_hh;
        sq_s22_reg[j] <= {sq_hh_s21_reg[j], sq_ll_s21_reg[j]}
                       + {{(SQ_W - PP_W - HALF_W - 1) {lh[PP_W-1]}}, lh, {(HALF_W + 1) {1'b0}}};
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
