// Upper-triangle covariance with two banks and block-floating output.
module fg_cov
  import fg_pkg::*;
#(
  parameter int unsigned N    = 16,
  parameter int unsigned MACS = 34
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  fg_vec_if.dst   vec,
  fg_ctx_if.dst   closed,
  fg_mat_if.src   mat,
  fg_cmpl_if.src  overrun
);

  // PLACEHOLDER OUTPUTS
  assign mat.start = '0;
  assign mat.ctx = '0;
  assign mat.exponent = '0;
  assign mat.zero = '0;
  assign mat.valid = '0;
  assign mat.row = '0;
  assign mat.col = '0;
  assign mat.value = '0;
  assign overrun.valid = '0;
  assign overrun.kind = CMPL_RESULT;
  assign overrun.record = '0;

endmodule
