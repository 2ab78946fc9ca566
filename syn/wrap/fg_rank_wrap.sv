// Synthesis top of the ranking unit with its interfaces as plain ports.
module fg_rank_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned M_MAX = 6
) (
  input logic clk_i,
  input logic rst_ni,
  // eigen
  input logic eigen_done_i,
  input ctx_t eigen_ctx_i,
  input logic [EXP_W-1:0] eigen_exponent_i,
  input logic eigen_zero_i,
  input logic [N-1:0][JAC_W-1:0] eigen_eig_i,
  output logic eigen_rd_en_o,
  output logic [$clog2(N)-1:0] eigen_rd_col_o,
  input logic [N-1:0][EVEC_W-1:0] eigen_rd_data_i,
  output logic eigen_release_results_o,
  // sub
  output logic sub_start_o,
  input logic sub_busy_i,
  output ctx_t sub_ctx_o,
  output logic [EXP_W-1:0] sub_exponent_o,
  output logic [N-1:0][EIG_W-1:0] sub_eig_o,
  output logic [DIM_W-1:0] sub_sources_max_o,
  output logic [DIM_W-1:0] sub_dim_o,
  output logic sub_noise_form_o,
  output logic [N/2-1:0][N/2-1:0][3:0][COL_W-1:0] sub_col_o,
  output logic [N/2-1:0][2:0][G_W-1:0] sub_gcoef_o,
  output logic [RECIP_W-1:0] sub_recip_o,
  output logic [RECIP_SHIFT_W-1:0] sub_recip_shift_o,
  // overrun
  output logic overrun_valid_o,
  input logic overrun_ready_i,
  output cmpl_kind_e overrun_kind_o,
  output record_t overrun_record_o
);

  // INTERFACES
  fg_eig_if #(.N(N)) eigen ();
  fg_sub_if #(.N(N)) sub ();
  fg_cmpl_if overrun ();

  // PORTS
  assign eigen.done = eigen_done_i;
  assign eigen.ctx = eigen_ctx_i;
  assign eigen.exponent = eigen_exponent_i;
  assign eigen.zero = eigen_zero_i;
  assign eigen.eig = eigen_eig_i;
  assign eigen_rd_en_o = eigen.rd_en;
  assign eigen_rd_col_o = eigen.rd_col;
  assign eigen.rd_data = eigen_rd_data_i;
  assign eigen_release_results_o = eigen.release_results;

  assign sub_start_o = sub.start;
  assign sub.busy = sub_busy_i;
  assign sub_ctx_o = sub.ctx;
  assign sub_exponent_o = sub.exponent;
  assign sub_eig_o = sub.eig;
  assign sub_sources_max_o = sub.sources_max;
  assign sub_dim_o = sub.dim;
  assign sub_noise_form_o = sub.noise_form;
  assign sub_col_o = sub.col;
  assign sub_gcoef_o = sub.gcoef;
  assign sub_recip_o = sub.recip;
  assign sub_recip_shift_o = sub.recip_shift;

  assign overrun_valid_o = overrun.valid;
  assign overrun.ready = overrun_ready_i;
  assign overrun_kind_o = overrun.kind;
  assign overrun_record_o = overrun.record;

  // UNIT
  fg_rank #(
    .N(N),
    .M_MAX(M_MAX)
  ) u_rank (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .eigen(eigen),
    .sub(sub),
    .overrun(overrun)
  );

endmodule
