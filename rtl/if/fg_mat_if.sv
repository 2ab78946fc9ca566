// Normalized covariance stream from the covariance unit into stage A.
interface fg_mat_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  localparam int unsigned IDX_W = $clog2(N);

  logic                     ready;  // stage A idle, a new matrix may start
  logic                     start;  // one clock ahead of the first entry
  ctx_t                     ctx;
  logic [EXP_W-1:0]         exponent;
  logic                     zero;  // largest diagonal below the signal floor
  logic                     valid;
  logic [IDX_W-1:0]         row;
  logic [IDX_W-1:0]         col;
  logic signed [MANT_W-1:0] value;

  modport src(
    input  ready,
    output start,
    output ctx,
    output exponent,
    output zero,
    output valid,
    output row,
    output col,
    output value
  );

  modport dst(
    output ready,
    input  start,
    input  ctx,
    input  exponent,
    input  zero,
    input  valid,
    input  row,
    input  col,
    input  value
  );
endinterface
