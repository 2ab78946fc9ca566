// Reduced-dimension polarization spectrum per grid point.
module fg_spec
  import fg_pkg::*;
#(
  parameter int unsigned N       = 16,
  parameter int unsigned SPEC_II = 1
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  fg_sub_if.dst    sub,
  fg_steer_if.dst  steer,
  fg_pval_if.src   pval
);

  // PLACEHOLDER OUTPUTS
  assign pval.valid = '0;
  assign pval.pcode = '0;
  assign pval.az = '0;
  assign pval.el = '0;
  assign pval.meta = '0;

endmodule
