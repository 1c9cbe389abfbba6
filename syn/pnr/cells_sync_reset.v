// Synchronous reset and latch mapping

// Flops with a synchronous reset or set
// The reset gate is a library cell, so ABC cannot merge the reset into logic that
// also reads the flop's own output. With the reset as the last gate, a netlist
// started from X leaves reset with known flops in simulation.
// Only rising-edge flops are matched, as the design has no others.
(* techmap_celltype = "$_SDFF_P[PN][01]_" *)
module isk_sync_reset_map (
    input  C,
    input  R,
    input  D,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam [7:0] LEVEL = _TECHMAP_CELLTYPE_[23:16];
  localparam [7:0] VALUE = _TECHMAP_CELLTYPE_[15:8];

  wire gated;

  isk_sync_reset_gate #(
      .LEVEL(LEVEL),
      .VALUE(VALUE)
  ) reset_gate (
      .R(R),
      .D(D),
      .Y(gated)
  );

  \$_DFF_P_ _TECHMAP_REPLACE_ (
      .C(C),
      .D(gated),
      .Q(Q)
  );

endmodule

// Hold the flop when disabled, then reset, as the reset wins over the enable
(* techmap_celltype = "$_SDFFE_P[PN][01][PN]_" *)
module isk_sync_reset_enable_map (
    input  C,
    input  R,
    input  E,
    input  D,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam [7:0] LEVEL = _TECHMAP_CELLTYPE_[31:24];
  localparam [7:0] VALUE = _TECHMAP_CELLTYPE_[23:16];
  localparam [7:0] ENABLE = _TECHMAP_CELLTYPE_[15:8];

  wire held;
  wire gated;

  generate
    if (ENABLE == "P") begin : g_enable_high
      \$_MUX_ hold (
          .A(Q),
          .B(D),
          .S(E),
          .Y(held)
      );
    end else begin : g_enable_low
      \$_MUX_ hold (
          .A(D),
          .B(Q),
          .S(E),
          .Y(held)
      );
    end
  endgenerate

  isk_sync_reset_gate #(
      .LEVEL(LEVEL),
      .VALUE(VALUE)
  ) reset_gate (
      .R(R),
      .D(held),
      .Y(gated)
  );

  \$_DFF_P_ _TECHMAP_REPLACE_ (
      .C(C),
      .D(gated),
      .Q(Q)
  );

endmodule

// Reset only while enabled, so the enable stays in front of the flop
(* techmap_celltype = "$_SDFFCE_P[PN][01][PN]_" *)
module isk_sync_reset_clock_enable_map (
    input  C,
    input  R,
    input  E,
    input  D,
    output Q
);

  parameter _TECHMAP_CELLTYPE_ = "";
  localparam [7:0] LEVEL = _TECHMAP_CELLTYPE_[31:24];
  localparam [7:0] VALUE = _TECHMAP_CELLTYPE_[23:16];
  localparam [7:0] ENABLE = _TECHMAP_CELLTYPE_[15:8];

  wire gated;

  isk_sync_reset_gate #(
      .LEVEL(LEVEL),
      .VALUE(VALUE)
  ) reset_gate (
      .R(R),
      .D(D),
      .Y(gated)
  );

  generate
    if (ENABLE == "P") begin : g_enable_high
      \$_DFFE_PP_ _TECHMAP_REPLACE_ (
          .C(C),
          .E(E),
          .D(gated),
          .Q(Q)
      );
    end else begin : g_enable_low
      \$_DFFE_PN_ _TECHMAP_REPLACE_ (
          .C(C),
          .E(E),
          .D(gated),
          .Q(Q)
      );
    end
  endgenerate

endmodule

// Force the data to the reset value with one AND2 or OR2
module isk_sync_reset_gate #(
    parameter [7:0] LEVEL = "N",
    parameter [7:0] VALUE = "0"
) (
    input  R,
    input  D,
    output Y
);

  wire control;

  generate
    if ((LEVEL == "N") == (VALUE == "0")) begin : g_direct
      assign control = R;
    end else begin : g_inverted
      \$_NOT_ invert (
          .A(R),
          .Y(control)
      );
    end

    if (VALUE == "0") begin : g_clear
      AND2x2_ASAP7_75t_R clear (
          .A(D),
          .B(control),
          .Y(Y)
      );
    end else begin : g_set
      OR2x2_ASAP7_75t_R set (
          .A(D),
          .B(control),
          .Y(Y)
      );
    end
  endgenerate

endmodule

// Map latches as the platform does, since this file takes the place of its map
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
