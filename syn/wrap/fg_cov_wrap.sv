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
  output record_t overrun_record_o,
  // cov_export
  output logic export_ahead_o,
  output logic [SEQ_W-1:0] export_ahead_seq_o,
  output logic export_ahead_request_o,
  output logic export_take_o,
  output logic export_header_valid_o,
  output logic [SEQ_W-1:0] export_seq_o,
  output logic [ID_W-1:0] export_dwell_id_o,
  output logic [FLAG_W-1:0] export_flags_o,
  output logic [EXP_W-1:0] export_exponent_o,
  output logic [LEN_W-1:0] export_snapshots_o,
  output logic [TIME_W-1:0] export_start_time_o,
  output logic [TIME_W-1:0] export_end_time_o,
  output logic export_entry_valid_o,
  output logic [ACC_W-1:0] export_entry_o,
  output logic export_entry_last_o
);

  // INTERFACES
  fg_vec_if #(.N(N)) vec ();
  fg_ctx_if closed ();
  fg_mat_if #(.N(N)) mat ();
  fg_cmpl_if overrun ();
  fg_export_if cov_export ();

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

  assign export_ahead_o = cov_export.ahead;
  assign export_ahead_seq_o = cov_export.ahead_seq;
  assign export_ahead_request_o = cov_export.ahead_request;
  assign export_take_o = cov_export.take;
  assign export_header_valid_o = cov_export.header_valid;
  assign export_seq_o = cov_export.seq;
  assign export_dwell_id_o = cov_export.dwell_id;
  assign export_flags_o = cov_export.flags;
  assign export_exponent_o = cov_export.exponent;
  assign export_snapshots_o = cov_export.snapshots;
  assign export_start_time_o = cov_export.start_time;
  assign export_end_time_o = cov_export.end_time;
  assign export_entry_valid_o = cov_export.entry_valid;
  assign export_entry_o = cov_export.entry;
  assign export_entry_last_o = cov_export.entry_last;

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
    .overrun(overrun),
    .cov_export(cov_export)
  );

endmodule
