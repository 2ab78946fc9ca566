// Active subspace bank of stage B with its dwell, and the stage handoff.
interface fg_sub_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  localparam int unsigned K = N / 2;

  logic                                start;  // bank swapped, stage B begins
  logic                                busy;  // stage B running
  ctx_t                                ctx;
  logic [EXP_W-1:0]                    exponent;
  logic [N-1:0][EIG_W-1:0]             eig;  // descending
  logic [DIM_W-1:0]                    sources_max;  // upper limit of the reported count
  logic [DIM_W-1:0]                    dim;
  logic                                noise_form;
  logic [K-1:0][K-1:0][3:0][COL_W-1:0] col;  // [column][element][x cos, x sin, x' cos, x' sin]
  logic [K-1:0][2:0][G_W-1:0]          gcoef;  // [element][cos^2, cos sin, sin^2]
  logic [RECIP_W-1:0]                  recip;  // 1/det G = recip * 2^-recip_shift
  logic [RECIP_SHIFT_W-1:0]            recip_shift;

  modport src(
    output start,
    input  busy,
    output ctx,
    output exponent,
    output eig,
    output sources_max,
    output dim,
    output noise_form,
    output col,
    output gcoef,
    output recip,
    output recip_shift
  );

  modport dst(
    input start,
    input ctx,
    input exponent,
    input eig,
    input sources_max,
    input dim,
    input noise_form,
    input col,
    input gcoef,
    input recip,
    input recip_shift
  );

  modport stage(
    input  start,
    output busy,
    input  ctx,
    input  exponent,
    input  eig,
    input  sources_max,
    input  dim,
    input  noise_form
  );
endinterface
