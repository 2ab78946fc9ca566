// Synthesis top of the valley search with its interfaces as plain ports.
module fg_valley_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned M_MAX = 6,
  parameter int unsigned SPEC_II = 1,
  parameter int unsigned POL_LATENCY = 133
) (
  input logic clk_i,
  input logic rst_ni,
  // sub
  input logic sub_start_i,
  output logic sub_busy_o,
  input ctx_t sub_ctx_i,
  input logic [EXP_W-1:0] sub_exponent_i,
  input logic [N-1:0][EIG_W-1:0] sub_eig_i,
  input logic [DIM_W-1:0] sub_sources_max_i,
  input logic [DIM_W-1:0] sub_dim_i,
  input logic sub_noise_form_i,
  // point
  output logic point_valid_o,
  output logic [ANGLE_W-1:0] point_az_o,
  output logic [ANGLE_W-1:0] point_el_o,
  output logic [META_W-1:0] point_meta_o,
  // pval
  input logic pval_valid_i,
  input logic [PCODE_W-1:0] pval_pcode_i,
  input logic [ANGLE_W-1:0] pval_az_i,
  input logic [ANGLE_W-1:0] pval_el_i,
  input logic [META_W-1:0] pval_meta_i,
  // pol
  input logic pol_valid_i,
  input logic [POL_W-1:0] pol_state_i,
  // result
  output logic result_valid_o,
  input logic result_ready_i,
  output cmpl_kind_e result_kind_o,
  output record_t result_record_o,
  // dump
  output logic dump_start_o,
  output logic dump_request_o,
  output logic [SEQ_W-1:0] dump_seq_o,
  output logic [ID_W-1:0] dump_dwell_id_o,
  output logic dump_valid_o,
  output logic [PCODE_W-1:0] dump_code_o,
  output logic dump_last_o,
  // stat
  output logic stat_stage_b_busy_o
);

  // INTERFACES
  fg_sub_if #(.N(N)) sub ();
  fg_point_if point ();
  fg_pval_if pval ();
  fg_pol_if pol ();
  fg_cmpl_if result ();
  fg_dump_if dump ();
  fg_stat_if stat ();

  // PORTS
  assign sub.start = sub_start_i;
  assign sub_busy_o = sub.busy;
  assign sub.ctx = sub_ctx_i;
  assign sub.exponent = sub_exponent_i;
  assign sub.eig = sub_eig_i;
  assign sub.sources_max = sub_sources_max_i;
  assign sub.dim = sub_dim_i;
  assign sub.noise_form = sub_noise_form_i;

  assign point_valid_o = point.valid;
  assign point_az_o = point.az;
  assign point_el_o = point.el;
  assign point_meta_o = point.meta;

  assign pval.valid = pval_valid_i;
  assign pval.pcode = pval_pcode_i;
  assign pval.az = pval_az_i;
  assign pval.el = pval_el_i;
  assign pval.meta = pval_meta_i;

  assign pol.valid = pol_valid_i;
  assign pol.state = pol_state_i;

  assign result_valid_o = result.valid;
  assign result.ready = result_ready_i;
  assign result_kind_o = result.kind;
  assign result_record_o = result.record;

  assign dump_start_o = dump.start;
  assign dump_request_o = dump.request;
  assign dump_seq_o = dump.seq;
  assign dump_dwell_id_o = dump.dwell_id;
  assign dump_valid_o = dump.valid;
  assign dump_code_o = dump.code;
  assign dump_last_o = dump.last;

  assign stat_stage_b_busy_o = stat.stage_b_busy;

  // UNIT
  fg_valley #(
    .N(N),
    .M_MAX(M_MAX),
    .SPEC_II(SPEC_II),
    .POL_LATENCY(POL_LATENCY)
  ) u_valley (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sub(sub),
    .point(point),
    .pval(pval),
    .pol(pol),
    .result(result),
    .dump(dump),
    .stat(stat)
  );

endmodule
