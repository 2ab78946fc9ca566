// Schedule, handoff and bank properties of the ranking unit.
module fg_rank_chk
  import fg_pkg::*;
#(
  parameter int unsigned N          = 16,
  parameter int unsigned M_MAX      = 6,
  parameter int unsigned HANDOFF_AT = 621
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     done,
  input logic                     rd_en,
  input logic                     release_results,
  input logic                     sub_start,
  input logic                     sub_busy,
  input logic       [  DIM_W-1:0] sub_dim,
  input logic       [  DIM_W-1:0] sub_sources_max,
  input logic                     sub_noise_form,
  input logic       [RECIP_W-1:0] sub_recip,
  input logic                     sub_det_low,
  input logic                     sub_col_zero,
  input logic                     overrun_valid,
  input logic                     start,
  input logic                     run,
  input logic                     handoff,
  input logic                     overrun_push,
  input logic                     active
);

  localparam int unsigned K = N / 2;

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // Releases since the start of the run
  logic [1:0] releases_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start) begin
      releases_q <= '0;
    end else if (release_results && releases_q != 2'd3) begin
      releases_q <= releases_q + 1'b1;
    end
  end

  // SCHEDULE
  a_duration :
  assert property (@(posedge clk_i) disable iff (off) start |-> ##(HANDOFF_AT+1) handoff);

  a_handoff_source :
  assert property (@(posedge clk_i) disable iff (off) handoff |-> run);

  a_release_once :
  assert property (@(posedge clk_i) disable iff (off) handoff |-> releases_q == 2'd1);

  a_read_spacing :
  assert property (@(posedge clk_i) disable iff (off) rd_en |=> !rd_en [* 3]);

  a_read_held :
  assert property (@(posedge clk_i) disable iff (off) rd_en |-> done && run);

  a_done_idle :
  assert property (@(posedge clk_i) disable iff (off) $rose(done) |-> !run);

  // HANDOFF
  a_start_free :
  assert property (@(posedge clk_i) disable iff (off) handoff && !sub_busy |=> sub_start);

  a_start_source :
  assert property (@(posedge clk_i) disable iff (off) sub_start |-> $past(handoff && !sub_busy));

  a_swap_on_start :
  assert property (@(posedge clk_i) disable iff (off) $changed(active) |-> sub_start);

  a_bank_limits :
  assert property (@(posedge clk_i) disable iff (off)
    sub_start |-> sub_dim <= DIM_W'(2 * M_MAX) && sub_sources_max <= DIM_W'(M_MAX)
      && sub_noise_form == (sub_dim > DIM_W'(K)) && sub_recip[RECIP_W-1]);

  // A dwell with det G0 below 1/16 hands over no source and no subspace.
  a_det_low_silent :
  assert property (@(posedge clk_i) disable iff (off)
    sub_start && sub_det_low |-> sub_sources_max == '0 && sub_dim == '0 && sub_col_zero);

  // OVERRUN
  a_overrun_source :
  assert property (@(posedge clk_i) disable iff (off) overrun_push == (handoff && sub_busy));

  // RESET
  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |=> !sub_start && !overrun_valid && !rd_en);

  // COVER
  c_overrun :
  cover property (@(posedge clk_i) disable iff (off) handoff && sub_busy);

  c_noise_form :
  cover property (@(posedge clk_i) disable iff (off) sub_start && sub_noise_form);

  c_det_low :
  cover property (@(posedge clk_i) disable iff (off) sub_start && sub_det_low);

endmodule

bind fg_rank fg_rank_chk #(
  .N         (N),
  .M_MAX     (M_MAX),
  .HANDOFF_AT(HANDOFF_AT)
) u_fg_rank_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .done           (eigen.done),
  .rd_en          (eigen.rd_en),
  .release_results(eigen.release_results),
  .sub_start      (sub.start),
  .sub_busy       (sub.busy),
  .sub_dim        (sub.dim),
  .sub_sources_max(sub.sources_max),
  .sub_noise_form (sub.noise_form),
  .sub_recip      (sub.recip),
  .sub_det_low    (sub.ctx.flags[FLAG_DETG_LOW]),
  .sub_col_zero   (sub.col == '0),
  .overrun_valid  (overrun.valid),
  .start          (start),
  .run            (run_q),
  .handoff        (handoff),
  .overrun_push   (overrun_now),
  .active         (active_q)
);
