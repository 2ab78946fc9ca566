// Per-point cosines and sines of the element phases.
interface fg_steer_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  localparam int unsigned K = N / 2;

  logic                         valid;
  logic [K-1:0][VEC_W-1:0]      c;
  logic [K-1:0][VEC_W-1:0]      s;
  logic [ANGLE_W-1:0]           az;
  logic [ANGLE_W-1:0]           el;
  logic [META_W-1:0]            meta;

  modport src(
    output valid,
    output c,
    output s,
    output az,
    output el,
    output meta
  );

  modport dst(
    input valid,
    input c,
    input s,
    input az,
    input el,
    input meta
  );
endinterface
