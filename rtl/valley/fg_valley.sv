// Coarse-to-fine valley search sequencer.
module fg_valley
  import fg_pkg::*;
#(
  parameter int unsigned N       = 16,
  parameter int unsigned M_MAX   = 6,
  parameter int unsigned SPEC_II = 1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  fg_sub_if.stage     sub,
  fg_point_if.src     point,
  fg_pval_if.dst      pval,
  fg_cmpl_if.src      result,
  fg_stat_if.stage_b  stat
);

  // PLACEHOLDER OUTPUTS
  assign sub.busy = '0;
  assign point.valid = '0;
  assign point.az = '0;
  assign point.el = '0;
  assign point.meta = '0;
  assign result.valid = '0;
  assign result.kind = CMPL_RESULT;
  assign result.record = '0;
  assign stat.stage_b_busy = '0;

endmodule
