// Flop and latch map that the flow applies ahead of dfflibmap, read as LATCH_MAP_FILE

// Latches, as in the platform map that this file replaces
module \$_DLATCH_P_ (
    input  E,
    input  D,
    output Q
);
  DHLx1_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .D  (D),
      .CLK(E),
      .Q  (Q)
  );
endmodule

module \$_DLATCH_N_ (
    input  E,
    input  D,
    output Q
);
  DLLx1_ASAP7_75t_R _TECHMAP_REPLACE_ (
      .D  (D),
      .CLK(E),
      .Q  (Q)
  );
endmodule

// We map every synchronous reset or set to its own AND or OR right at the flop's D pin, with the
// next-state logic ahead of it kept apart as a net of its own. When ABC folds the reset into the
// next-state logic, a gate-level simulation from X can keep a flop at X through reset (X AND NOT
// X), although silicon resets it. ABC still maps the gate and its reset side, so it buffers a reset
// or clear that reaches hundreds of flops.
(* techmap_celltype = "$__TAK_RESET_LAST" *)
module tak_reset_last_gate #(
    parameter RESET_POSITIVE = 1,
    parameter RESET_VALUE    = 0
) (
    input  D,
    input  R,
    output Y
);
  (* keep *)
  wire next_state;
  wire reset_term;

  assign next_state = D;

  generate
    if (RESET_POSITIVE == (RESET_VALUE == 1)) begin : g_direct
      assign reset_term = R;
    end else begin : g_inverted
      \$_NOT_ invert (
          .A(R),
          .Y(reset_term)
      );
    end

    if (RESET_VALUE == 1) begin : g_set
      \$_OR_ _TECHMAP_REPLACE_ (
          .A(next_state),
          .B(reset_term),
          .Y(Y)
      );
    end else begin : g_reset
      \$_AND_ _TECHMAP_REPLACE_ (
          .A(next_state),
          .B(reset_term),
          .Y(Y)
      );
    end
  endgenerate
endmodule

// Plain flop with a synchronous reset or set
(* techmap_celltype = "$_SDFF_NN0_ $_SDFF_NN1_ $_SDFF_NP0_ $_SDFF_NP1_ $_SDFF_PN0_ $_SDFF_PN1_ $_SDFF_PP0_ $_SDFF_PP1_" *)
module tak_reset_last_sdff (
    input  C,
    input  D,
    input  R,
    output Q
);
  parameter _TECHMAP_CELLTYPE_ = "";

  // polarities from the type name, read from its end
  localparam CLOCK_POSITIVE = _TECHMAP_CELLTYPE_[31:24] == "P";
  localparam RESET_POSITIVE = _TECHMAP_CELLTYPE_[23:16] == "P";
  localparam RESET_VALUE = _TECHMAP_CELLTYPE_[15:8] == "1";

  wire next;

  \$__TAK_RESET_LAST #(
      .RESET_POSITIVE(RESET_POSITIVE),
      .RESET_VALUE   (RESET_VALUE)
  ) \_TECHMAP_REPLACE_.reset_last  (
      .D(D),
      .R(R),
      .Y(next)
  );

  generate
    if (CLOCK_POSITIVE) begin : g_rise
      \$_DFF_P_ _TECHMAP_REPLACE_ (
          .C(C),
          .D(next),
          .Q(Q)
      );
    end else begin : g_fall
      \$_DFF_N_ _TECHMAP_REPLACE_ (
          .C(C),
          .D(next),
          .Q(Q)
      );
    end
  endgenerate
endmodule

// Enable flop whose reset wins over the enable (SDFFE), or only acts when enabled (SDFFCE). The
// hold mux goes ahead of the reset gate, so reset also overrides the hold path. For SDFFCE, the
// reset term is the enable and the reset together.
(* techmap_celltype = "$_SDFFE_NN0N_ $_SDFFE_NN0P_ $_SDFFE_NN1N_ $_SDFFE_NN1P_ $_SDFFE_NP0N_ $_SDFFE_NP0P_ $_SDFFE_NP1N_ $_SDFFE_NP1P_ $_SDFFE_PN0N_ $_SDFFE_PN0P_ $_SDFFE_PN1N_ $_SDFFE_PN1P_ $_SDFFE_PP0N_ $_SDFFE_PP0P_ $_SDFFE_PP1N_ $_SDFFE_PP1P_ $_SDFFCE_NN0N_ $_SDFFCE_NN0P_ $_SDFFCE_NN1N_ $_SDFFCE_NN1P_ $_SDFFCE_NP0N_ $_SDFFCE_NP0P_ $_SDFFCE_NP1N_ $_SDFFCE_NP1P_ $_SDFFCE_PN0N_ $_SDFFCE_PN0P_ $_SDFFCE_PN1N_ $_SDFFCE_PN1P_ $_SDFFCE_PP0N_ $_SDFFCE_PP0P_ $_SDFFCE_PP1N_ $_SDFFCE_PP1P_" *)
module tak_reset_last_sdffe (
    input  C,
    input  D,
    input  R,
    input  E,
    output Q
);
  parameter _TECHMAP_CELLTYPE_ = "";

  localparam CLOCK_POSITIVE = _TECHMAP_CELLTYPE_[39:32] == "P";
  localparam RESET_POSITIVE = _TECHMAP_CELLTYPE_[31:24] == "P";
  localparam RESET_VALUE = _TECHMAP_CELLTYPE_[23:16] == "1";
  localparam ENABLE_POSITIVE = _TECHMAP_CELLTYPE_[15:8] == "P";
  localparam ENABLE_GATES_RESET = _TECHMAP_CELLTYPE_[63:48] == "CE";

  wire hold_next;
  wire reset;
  wire next;

  // hold mux
  generate
    if (ENABLE_POSITIVE) begin : g_enable_high
      \$_MUX_ hold (
          .A(Q),
          .B(D),
          .S(E),
          .Y(hold_next)
      );
    end else begin : g_enable_low
      \$_MUX_ hold (
          .A(D),
          .B(Q),
          .S(E),
          .Y(hold_next)
      );
    end
  endgenerate

  // reset term
  generate
    if (ENABLE_GATES_RESET) begin : g_gated
      wire reset_active;
      wire enable_active;

      if (RESET_POSITIVE) begin : g_reset_high
        assign reset_active = R;
      end else begin : g_reset_low
        \$_NOT_ invert (
            .A(R),
            .Y(reset_active)
        );
      end

      if (ENABLE_POSITIVE) begin : g_enable_high
        assign enable_active = E;
      end else begin : g_enable_low
        \$_NOT_ invert (
            .A(E),
            .Y(enable_active)
        );
      end

      \$_AND_ both (
          .A(reset_active),
          .B(enable_active),
          .Y(reset)
      );
    end else begin : g_plain
      assign reset = R;
    end
  endgenerate

  \$__TAK_RESET_LAST #(
      .RESET_POSITIVE(ENABLE_GATES_RESET ? 1 : RESET_POSITIVE),
      .RESET_VALUE   (RESET_VALUE)
  ) \_TECHMAP_REPLACE_.reset_last  (
      .D(hold_next),
      .R(reset),
      .Y(next)
  );

  generate
    if (CLOCK_POSITIVE) begin : g_rise
      \$_DFF_P_ _TECHMAP_REPLACE_ (
          .C(C),
          .D(next),
          .Q(Q)
      );
    end else begin : g_fall
      \$_DFF_N_ _TECHMAP_REPLACE_ (
          .C(C),
          .D(next),
          .Q(Q)
      );
    end
  endgenerate
endmodule
