// Element phase cosines and sines per grid point.
module fg_steer
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  fg_sub_if.dst    sub,
  fg_point_if.dst  point,
  fg_steer_if.src  steer
);

  // PLACEHOLDER OUTPUTS
  assign steer.valid = '0;
  assign steer.c = '0;
  assign steer.s = '0;
  assign steer.az = '0;
  assign steer.el = '0;
  assign steer.meta = '0;

endmodule
