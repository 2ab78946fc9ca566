// Layout top of the Jacobi unit reduced to six elements (three rotation units).
module fg_jacobi_n6_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 6
) (
  input logic clk_i,
  input logic rst_ni,
  // mat
  output logic mat_ready_o,
  input logic mat_start_i,
  input ctx_t mat_ctx_i,
  input logic [EXP_W-1:0] mat_exponent_i,
  input logic mat_zero_i,
  input logic mat_valid_i,
  input logic [$clog2(N)-1:0] mat_row_i,
  input logic [$clog2(N)-1:0] mat_col_i,
  input logic signed [MANT_W-1:0] mat_value_i,
  // eigen
  output logic eigen_done_o,
  output ctx_t eigen_ctx_o,
  output logic [EXP_W-1:0] eigen_exponent_o,
  output logic eigen_zero_o,
  output logic [N-1:0][JAC_W-1:0] eigen_eig_o,
  input logic eigen_rd_en_i,
  input logic [$clog2(N)-1:0] eigen_rd_col_i,
  output logic [N-1:0][EVEC_W-1:0] eigen_rd_data_o,
  input logic eigen_release_results_i,
  // stat
  output logic stat_stage_a_busy_o
);

  // INTERFACES
  fg_mat_if #(.N(N)) mat ();
  fg_eig_if #(.N(N)) eigen ();
  fg_stat_if stat ();

  // PORTS
  assign mat_ready_o = mat.ready;
  assign mat.start = mat_start_i;
  assign mat.ctx = mat_ctx_i;
  assign mat.exponent = mat_exponent_i;
  assign mat.zero = mat_zero_i;
  assign mat.valid = mat_valid_i;
  assign mat.row = mat_row_i;
  assign mat.col = mat_col_i;
  assign mat.value = mat_value_i;

  assign eigen_done_o = eigen.done;
  assign eigen_ctx_o = eigen.ctx;
  assign eigen_exponent_o = eigen.exponent;
  assign eigen_zero_o = eigen.zero;
  assign eigen_eig_o = eigen.eig;
  assign eigen.rd_en = eigen_rd_en_i;
  assign eigen.rd_col = eigen_rd_col_i;
  assign eigen_rd_data_o = eigen.rd_data;
  assign eigen.release_results = eigen_release_results_i;

  assign stat_stage_a_busy_o = stat.stage_a_busy;

  // UNIT
  fg_jacobi #(
    .N(N)
  ) u_jacobi (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mat(mat),
    .eigen(eigen),
    .stat(stat)
  );

endmodule
