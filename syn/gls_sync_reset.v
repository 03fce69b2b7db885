// Synchronous reset gates for the gate-level netlist

(* techmap_celltype = "$_SDFF_PN0_ $_SDFF_PP0_ $_SDFF_PN1_ $_SDFF_PP1_" *)
module bsk_gls_sdff (
    input  C,
    input  D,
    input  R,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam RESET_HIGH = _TECHMAP_CELLTYPE_[23:16] == "P";
  localparam RESET_ONE = _TECHMAP_CELLTYPE_[15:8] == "1";

  wire gated;

  bsk_gls_reset_gate #(
      .RESET_HIGH(RESET_HIGH),
      .RESET_ONE (RESET_ONE)
  ) u_gate (
      .D(D),
      .R(R),
      .Y(gated)
  );

  \$_DFF_P_ u_flop (
      .C(C),
      .D(gated),
      .Q(Q)
  );

endmodule

(* techmap_celltype = "$_SDFFE_PN0P_ $_SDFFE_PP0P_ $_SDFFE_PN1P_ $_SDFFE_PP1P_ $_SDFFE_PN0N_ $_SDFFE_PP0N_ $_SDFFE_PN1N_ $_SDFFE_PP1N_" *)
module bsk_gls_sdffe (
    input  C,
    input  D,
    input  R,
    input  E,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam RESET_HIGH = _TECHMAP_CELLTYPE_[31:24] == "P";
  localparam RESET_ONE = _TECHMAP_CELLTYPE_[23:16] == "1";
  localparam ENABLE_HIGH = _TECHMAP_CELLTYPE_[15:8] == "P";

  wire held;
  wire gated;

  // Reset wins over the enable
  if (ENABLE_HIGH) begin : g_high
    \$_MUX_ u_hold (
        .A(Q),
        .B(D),
        .S(E),
        .Y(held)
    );
  end else begin : g_low
    \$_MUX_ u_hold (
        .A(D),
        .B(Q),
        .S(E),
        .Y(held)
    );
  end

  bsk_gls_reset_gate #(
      .RESET_HIGH(RESET_HIGH),
      .RESET_ONE (RESET_ONE)
  ) u_gate (
      .D(held),
      .R(R),
      .Y(gated)
  );

  \$_DFF_P_ u_flop (
      .C(C),
      .D(gated),
      .Q(Q)
  );

endmodule

(* techmap_celltype = "$_SDFFCE_PN0P_ $_SDFFCE_PP0P_ $_SDFFCE_PN1P_ $_SDFFCE_PP1P_ $_SDFFCE_PN0N_ $_SDFFCE_PP0N_ $_SDFFCE_PN1N_ $_SDFFCE_PP1N_" *)
module bsk_gls_sdffce (
    input  C,
    input  D,
    input  R,
    input  E,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam RESET_HIGH = _TECHMAP_CELLTYPE_[31:24] == "P";
  localparam RESET_ONE = _TECHMAP_CELLTYPE_[23:16] == "1";
  localparam ENABLE_HIGH = _TECHMAP_CELLTYPE_[15:8] == "P";

  wire gated;

  // Enable wins over the reset
  bsk_gls_reset_gate #(
      .RESET_HIGH(RESET_HIGH),
      .RESET_ONE (RESET_ONE)
  ) u_gate (
      .D(D),
      .R(R),
      .Y(gated)
  );

  if (ENABLE_HIGH) begin : g_high
    \$_DFFE_PP_ u_flop (
        .C(C),
        .D(gated),
        .E(E),
        .Q(Q)
    );
  end else begin : g_low
    \$_DFFE_PN_ u_flop (
        .C(C),
        .D(gated),
        .E(E),
        .Q(Q)
    );
  end

endmodule

// One library gate, which ABC does not see
(* techmap_celltype = "bsk_gls_reset_gate" *)
module bsk_gls_reset_gate_map (
    input  D,
    input  R,
    output Y
);

  parameter RESET_HIGH = 0;
  parameter RESET_ONE = 0;

  wire active_low;

  if (RESET_HIGH) begin : g_high
    INVx1_ASAP7_75t_R u_invert (
        .A(R),
        .Y(active_low)
    );
  end else begin : g_low
    assign active_low = R;
  end

  if (RESET_ONE) begin : g_one
    wire active_high;
    INVx1_ASAP7_75t_R u_polarity (
        .A(active_low),
        .Y(active_high)
    );
    OR2x2_ASAP7_75t_R u_gate (
        .A(D),
        .B(active_high),
        .Y(Y)
    );
  end else begin : g_zero
    AND2x2_ASAP7_75t_R u_gate (
        .A(D),
        .B(active_low),
        .Y(Y)
    );
  end

endmodule
