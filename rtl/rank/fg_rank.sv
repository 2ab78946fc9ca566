// Eigenvalue ranking, source count and subspace banks.
module fg_rank
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  fg_eig_if.dst   eigen,
  fg_sub_if.src   sub,
  fg_cmpl_if.src  overrun
);

  // PLACEHOLDER OUTPUTS
  assign eigen.rd_en = '0;
  assign eigen.rd_col = '0;
  assign eigen.release_results = '0;
  assign sub.start = '0;
  assign sub.ctx = '0;
  assign sub.exponent = '0;
  assign sub.eig = '0;
  assign sub.sources_max = '0;
  assign sub.dim = '0;
  assign sub.noise_form = '0;
  assign sub.col = '0;
  assign sub.gcoef = '0;
  assign sub.recip = '0;
  assign sub.recip_shift = '0;
  assign overrun.valid = '0;
  assign overrun.kind = CMPL_RESULT;
  assign overrun.record = '0;

endmodule
