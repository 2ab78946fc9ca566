// Synthesis top of the steering unit with its interfaces as plain ports.
module fg_steer_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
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
  // point
  input logic point_valid_i,
  input logic [ANGLE_W-1:0] point_az_i,
  input logic [ANGLE_W-1:0] point_el_i,
  input logic [META_W-1:0] point_meta_i,
  // steer
  output logic steer_valid_o,
  output logic [N/2-1:0][VEC_W-1:0] steer_c_o,
  output logic [N/2-1:0][VEC_W-1:0] steer_s_o,
  output logic [ANGLE_W-1:0] steer_az_o,
  output logic [ANGLE_W-1:0] steer_el_o,
  output logic [META_W-1:0] steer_meta_o
);

  // INTERFACES
  fg_sub_if #(.N(N)) sub ();
  fg_point_if point ();
  fg_steer_if #(.N(N)) steer ();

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

  assign point.valid = point_valid_i;
  assign point.az = point_az_i;
  assign point.el = point_el_i;
  assign point.meta = point_meta_i;

  assign steer_valid_o = steer.valid;
  assign steer_c_o = steer.c;
  assign steer_s_o = steer.s;
  assign steer_az_o = steer.az;
  assign steer_el_o = steer.el;
  assign steer_meta_o = steer.meta;

  // UNIT
  fg_steer #(
    .N(N)
  ) u_steer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sub(sub),
    .point(point),
    .steer(steer)
  );

endmodule
