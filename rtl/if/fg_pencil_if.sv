// Pencil terms of a grid point, from the spectrum unit to the polarization unit.
interface fg_pencil_if
  import fg_pkg::*;
();
  localparam int unsigned TERM_W = 37;  // the spectrum unit's determinant operands
  localparam int unsigned SHIFT_W = 8;  // 2 sigma + tau, at most 130
  localparam int unsigned TERM_FRAC = 26;  // fraction bits before the block shifts

  logic                     valid;
  logic signed [TERM_W-1:0] plus;  // A00 + A11
  logic signed [TERM_W-1:0] minus;  // A00 - A11
  logic signed [TERM_W-1:0] mixed;  // A01
  logic        [SHIFT_W-1:0] shift;  // the terms carry TERM_FRAC + shift fraction bits
  logic        [ANGLE_W-1:0] az;
  logic        [ANGLE_W-1:0] el;
  logic        [ META_W-1:0] meta;

  modport src(
    output valid,
    output plus,
    output minus,
    output mixed,
    output shift,
    output az,
    output el,
    output meta
  );

  modport dst(
    input valid,
    input plus,
    input minus,
    input mixed,
    input shift,
    input az,
    input el,
    input meta
  );
endinterface
