// Synthesis top of the spectrum unit with its interfaces as plain ports.
module fg_spec_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned SPEC_II = 1
) (
  input logic clk_i,
  input logic rst_ni,
  // sub
  input logic sub_start_i,
  input ctx_t sub_ctx_i,
  input logic [EXP_W-1:0] sub_exponent_i,
  input logic [N-1:0][EIG_W-1:0] sub_eig_i,
  input logic [DIM_W-1:0] sub_sources_max_i,
  input logic [DIM_W-1:0] sub_dim_i,
  input logic sub_noise_form_i,
  input logic [N/2-1:0][N/2-1:0][3:0][COL_W-1:0] sub_col_i,
  input logic [N/2-1:0][2:0][G_W-1:0] sub_gcoef_i,
  input logic [RECIP_W-1:0] sub_recip_i,
  input logic [RECIP_SHIFT_W-1:0] sub_recip_shift_i,
  // steer
  input logic steer_valid_i,
  input logic [N/2-1:0][VEC_W-1:0] steer_c_i,
  input logic [N/2-1:0][VEC_W-1:0] steer_s_i,
  input logic [ANGLE_W-1:0] steer_az_i,
  input logic [ANGLE_W-1:0] steer_el_i,
  input logic [META_W-1:0] steer_meta_i,
  // pval
  output logic pval_valid_o,
  output logic [PCODE_W-1:0] pval_pcode_o,
  output logic [ANGLE_W-1:0] pval_az_o,
  output logic [ANGLE_W-1:0] pval_el_o,
  output logic [META_W-1:0] pval_meta_o
);

  // INTERFACES
  fg_sub_if #(.N(N)) sub ();
  fg_steer_if #(.N(N)) steer ();
  fg_pval_if pval ();
  fg_pencil_if pencil ();

  // PORTS
  assign sub.start = sub_start_i;
  assign sub.ctx = sub_ctx_i;
  assign sub.exponent = sub_exponent_i;
  assign sub.eig = sub_eig_i;
  assign sub.sources_max = sub_sources_max_i;
  assign sub.dim = sub_dim_i;
  assign sub.noise_form = sub_noise_form_i;
  assign sub.col = sub_col_i;
  assign sub.gcoef = sub_gcoef_i;
  assign sub.recip = sub_recip_i;
  assign sub.recip_shift = sub_recip_shift_i;

  assign steer.valid = steer_valid_i;
  assign steer.c = steer_c_i;
  assign steer.s = steer_s_i;
  assign steer.az = steer_az_i;
  assign steer.el = steer_el_i;
  assign steer.meta = steer_meta_i;

  assign pval_valid_o = pval.valid;
  assign pval_pcode_o = pval.pcode;
  assign pval_az_o = pval.az;
  assign pval_el_o = pval.el;
  assign pval_meta_o = pval.meta;

  // UNIT
  fg_spec #(
    .N(N),
    .SPEC_II(SPEC_II)
  ) u_spec (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sub(sub),
    .steer(steer),
    .pval(pval),
    .pencil(pencil)
  );

endmodule
