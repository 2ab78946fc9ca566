// Eigenvalues and an eigenvector read port from the Jacobi unit to the ranking unit.
interface fg_eig_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned READ_LATENCY = 2;

  logic                                 done;  // results valid and held until release
  ctx_t                                 ctx;
  logic [EXP_W-1:0]                     exponent;
  logic                                 zero;
  logic [N-1:0][JAC_W-1:0]              eig;  // diagonal, in original index order
  logic                                 rd_en;
  logic [IDX_W-1:0]                     rd_col;  // eigenvector of eig[rd_col]
  logic [N-1:0][EVEC_W-1:0]             rd_data;  // READ_LATENCY clocks after rd_en
  logic                                 release_results;

  modport src(
    output done,
    output ctx,
    output exponent,
    output zero,
    output eig,
    input  rd_en,
    input  rd_col,
    output rd_data,
    input  release_results
  );

  modport dst(
    input  done,
    input  ctx,
    input  exponent,
    input  zero,
    input  eig,
    output rd_en,
    output rd_col,
    input  rd_data,
    output release_results
  );
endinterface
