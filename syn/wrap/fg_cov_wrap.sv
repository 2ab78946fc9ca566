// Synthesis top of the covariance unit with its interfaces as plain ports.
module fg_cov_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned MACS = 34
) (
  input logic clk_i,
  input logic rst_ni,
  // vec
  input logic vec_valid_i,
  input logic [N-1:0][Y_W-1:0] vec_y_i,
  input logic vec_first_i,
  input logic vec_last_i,
  input logic vec_bank_i,
  // closed
  input logic closed_valid_i,
  input ctx_t closed_ctx_i,
  // mat
  input logic mat_ready_i,
  output logic mat_start_o,
  output ctx_t mat_ctx_o,
  output logic [EXP_W-1:0] mat_exponent_o,
  output logic mat_zero_o,
  output logic mat_valid_o,
  output logic [$clog2(N)-1:0] mat_row_o,
  output logic [$clog2(N)-1:0] mat_col_o,
  output logic signed [MANT_W-1:0] mat_value_o,
  // overrun
  output logic overrun_valid_o,
  input logic overrun_ready_i,
  output cmpl_kind_e overrun_kind_o,
  output record_t overrun_record_o
);

  // INTERFACES
  fg_vec_if #(.N(N)) vec ();
  fg_ctx_if closed ();
  fg_mat_if #(.N(N)) mat ();
  fg_cmpl_if overrun ();

  // PORTS
  assign vec.valid = vec_valid_i;
  assign vec.y = vec_y_i;
  assign vec.first = vec_first_i;
  assign vec.last = vec_last_i;
  assign vec.bank = vec_bank_i;

  assign closed.valid = closed_valid_i;
  assign closed.ctx = closed_ctx_i;

  assign mat.ready = mat_ready_i;
  assign mat_start_o = mat.start;
  assign mat_ctx_o = mat.ctx;
  assign mat_exponent_o = mat.exponent;
  assign mat_zero_o = mat.zero;
  assign mat_valid_o = mat.valid;
  assign mat_row_o = mat.row;
  assign mat_col_o = mat.col;
  assign mat_value_o = mat.value;

  assign overrun_valid_o = overrun.valid;
  assign overrun.ready = overrun_ready_i;
  assign overrun_kind_o = overrun.kind;
  assign overrun_record_o = overrun.record;

  // UNIT
  fg_cov #(
    .N(N),
    .MACS(MACS)
  ) u_cov (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .vec(vec),
    .closed(closed),
    .mat(mat),
    .overrun(overrun)
  );

endmodule
