// Schedule properties of the vectoring unit.
module fg_jacobi_vect_chk #(
  parameter int unsigned ITER_V = 28,
  parameter int unsigned ITER_R = 28,
  localparam int unsigned COUNT_W = $clog2(ITER_V + 1),
  localparam int unsigned TURN_W = $clog2(ITER_R + 1)
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               begin_i,
  input logic               angle_i,
  input logic [COUNT_W-1:0] vect_count,
  input logic [ TURN_W-1:0] turn_count
);

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // The angle is taken exactly when the last iteration is done, and a new
  // pair starts only once the direction bits of the last are all out.
  a_angle_complete :
  assert property (@(posedge clk_i) disable iff (off)
    angle_i |-> vect_count == COUNT_W'(ITER_V) && !$past(begin_i));

  a_angle_on_time :
  assert property (@(posedge clk_i) disable iff (off)
    $rose(vect_count == COUNT_W'(ITER_V)) |-> angle_i);

  a_begin_idle :
  assert property (@(posedge clk_i) disable iff (off)
    begin_i |-> vect_count == COUNT_W'(ITER_V) && turn_count == TURN_W'(ITER_R));

endmodule

bind fg_jacobi_vect fg_jacobi_vect_chk #(
  .ITER_V(ITER_V),
  .ITER_R(ITER_R)
) u_fg_jacobi_vect_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .begin_i   (begin_i),
  .angle_i   (angle_i),
  .vect_count(vect_count_q),
  .turn_count(turn_count_q)
);
