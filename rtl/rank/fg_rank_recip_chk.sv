// Schedule properties of the Gram terms and reciprocal.
module fg_rank_recip_chk #(
  parameter int unsigned CLOCKS = 84,
  parameter int unsigned DET_AT = 20,
  localparam int unsigned STEP_W = $clog2(CLOCKS + 1)
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              start_i,
  input logic              run,
  input logic [STEP_W-1:0] step,
  input logic              det_low,
  input logic              det_small  // det G0 of 4 units or less
);

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // SCHEDULE
  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |=> !run);

  a_run_length :
  assert property (@(posedge clk_i) disable iff (off)
    start_i |=> (run && !start_i) [* CLOCKS] ##1 !run);

  // The determinant flags are results of the dwell. They are taken once, in
  // the determinant's clock, and hold until the next dwell's. The comparison
  // is four-state because the flags have no reset value.
  a_flags_held :
  assert property (@(posedge clk_i) disable iff (off)
    !(run && step == STEP_W'(DET_AT)) |=> det_low === $past(det_low) && det_small === $past(det_small));

endmodule

bind fg_rank_recip fg_rank_recip_chk #(
  .CLOCKS(CLOCKS),
  .DET_AT(DET_AT)
) u_fg_rank_recip_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .start_i  (start_i),
  .run      (run_q),
  .step     (step_q),
  .det_low  (det_low_o),
  .det_small(small_q)
);
