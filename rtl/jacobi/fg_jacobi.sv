// Parallel cyclic Jacobi eigendecomposition.
module fg_jacobi
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  fg_mat_if.dst       mat,
  fg_eig_if.src       eigen,
  fg_stat_if.stage_a  stat
);

  // PLACEHOLDER OUTPUTS
  assign mat.ready = '0;
  assign eigen.done = '0;
  assign eigen.ctx = '0;
  assign eigen.exponent = '0;
  assign eigen.zero = '0;
  assign eigen.eig = '0;
  assign eigen.rd_data = '0;
  assign stat.stage_a_busy = '0;

endmodule
