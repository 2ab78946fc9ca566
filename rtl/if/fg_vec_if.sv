// Real-valued snapshot vectors from the transform to the covariance.
interface fg_vec_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  logic                  valid;
  logic [N-1:0][Y_W-1:0] y;
  logic                  first;
  logic                  last;
  logic                  bank;

  modport src(
    output valid,
    output y,
    output first,
    output last,
    output bank
  );

  modport dst(
    input valid,
    input y,
    input first,
    input last,
    input bank
  );
endinterface
