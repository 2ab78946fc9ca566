// Synthesis top of the polarization unit with its interfaces as plain ports.
module fg_polar_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic clk_i,
  input logic rst_ni,
  // sub
  input logic sub_start_i,
  input ctx_t sub_ctx_i,
  input logic sub_noise_form_i,
  input logic [N/2-1:0][2:0][G_W-1:0] sub_gcoef_i,
  input logic [RECIP_W-1:0] sub_recip_i,
  input logic [RECIP_SHIFT_W-1:0] sub_recip_shift_i,
  // pencil
  input logic pencil_valid_i,
  input logic [36:0] pencil_plus_i,
  input logic [36:0] pencil_minus_i,
  input logic [36:0] pencil_mixed_i,
  input logic [6:0] pencil_shift_i,
  input logic [ANGLE_W-1:0] pencil_az_i,
  input logic [ANGLE_W-1:0] pencil_el_i,
  input logic [META_W-1:0] pencil_meta_i,
  // pol
  output logic pol_valid_o,
  output logic [POL_W-1:0] pol_state_o
);

  // INTERFACES
  fg_sub_if #(.N(N)) sub ();
  fg_pencil_if pencil ();
  fg_pol_if pol ();

  // PORTS
  assign sub.start = sub_start_i;
  assign sub.ctx = sub_ctx_i;
  assign sub.exponent = '0;
  assign sub.eig = '0;
  assign sub.sources_max = '0;
  assign sub.dim = '0;
  assign sub.noise_form = sub_noise_form_i;
  assign sub.col = '0;
  assign sub.gcoef = sub_gcoef_i;
  assign sub.recip = sub_recip_i;
  assign sub.recip_shift = sub_recip_shift_i;

  assign pencil.valid = pencil_valid_i;
  assign pencil.plus = pencil_plus_i;
  assign pencil.minus = pencil_minus_i;
  assign pencil.mixed = pencil_mixed_i;
  assign pencil.shift = pencil_shift_i;
  assign pencil.az = pencil_az_i;
  assign pencil.el = pencil_el_i;
  assign pencil.meta = pencil_meta_i;

  assign pol_valid_o = pol.valid;
  assign pol_state_o = pol.state;

  // UNIT
  fg_polar #(
    .N(N)
  ) u_polar (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .sub(sub),
    .pencil(pencil),
    .pol(pol)
  );

endmodule
