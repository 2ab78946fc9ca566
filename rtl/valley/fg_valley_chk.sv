// Issue, busy and completion properties of the search sequencer.
module fg_valley_chk
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX        = 6,
  parameter int unsigned SPEC_II      = 1,
  parameter int unsigned PIPE_LATENCY = 61
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        start,
  input logic                        busy,
  input logic                        full_circle,
  input logic       [AZ_COUNT_W-1:0] az_count,
  input logic       [EL_COUNT_W-1:0] el_count,
  input logic       [     WIN_W-1:0] mid_size,
  input logic       [     WIN_W-1:0] fine_size,
  input logic                        stage_busy,
  input logic                        point_valid,
  input logic                        pval_valid,
  input logic                        result_valid,
  input cmpl_kind_e                  result_kind,
  input logic       [     DIM_W-1:0] result_sources,
  input logic                        dump_start,
  input logic                        dump_request,
  input logic                        dump_valid,
  input logic                        dump_last
);

  localparam int unsigned SETUP = 10;  // start clock and setup
  localparam int unsigned DRAIN = PIPE_LATENCY + 7;
  localparam int unsigned PLAN = M_MAX + 3;
  localparam int unsigned FINISH = 3;

  logic rst_q;
  logic off;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  assign off = !rst_ni || !rst_q;

  // Stage duration from the grid alone
  function automatic int unsigned duration();
    int unsigned columns;
    int unsigned clocks;
    columns = int'(az_count) + (full_circle ? 2 : 0);
    clocks  = SETUP + columns * int'(el_count) * SPEC_II + DRAIN;
    if (!full_circle) begin
      clocks += int'(el_count);
    end
    if (mid_size != '0) begin
      clocks += PLAN + M_MAX * int'(mid_size) * int'(mid_size) * SPEC_II + DRAIN;
    end
    clocks += PLAN + M_MAX * int'(fine_size) * int'(fine_size) * SPEC_II + DRAIN + FINISH;
    return clocks;
  endfunction

  int unsigned expected_q;
  int unsigned elapsed_q;
  logic [1:0] open_q;  // starts not yet completed

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      elapsed_q <= 0;
      open_q    <= '0;
    end else begin
      if (start) begin
        expected_q <= duration();
        elapsed_q  <= 1;
      end else if (busy) begin
        elapsed_q <= elapsed_q + 1;
      end
      open_q <= open_q + 2'(start) - 2'(result_valid);
    end
  end

  // Points on their way through steering and spectrum, cleared by reset like
  // the units themselves
  logic [PIPE_LATENCY-1:0] flight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[PIPE_LATENCY-2:0], point_valid};
    end
  end

  // ISSUE
  if (SPEC_II > 1) begin : g_spacing
    a_spacing :
    assert property (@(posedge clk_i) disable iff (off)
      point_valid |=> !point_valid [* SPEC_II-1]);
  end

  a_point_busy :
  assert property (@(posedge clk_i) disable iff (off) point_valid |-> busy);

  a_pval_latency :
  assert property (@(posedge clk_i) disable iff (off) pval_valid == flight_q[PIPE_LATENCY-1]);

  a_pval_busy :
  assert property (@(posedge clk_i) disable iff (off) pval_valid |-> busy);

  // BUSY
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (off) start |-> !busy);

  a_busy_rise :
  assert property (@(posedge clk_i) disable iff (off) start |=> busy);

  a_busy_hold :
  assert property (@(posedge clk_i) disable iff (off) busy && !result_valid |=> busy);

  a_busy_fall :
  assert property (@(posedge clk_i) disable iff (off) result_valid |=> !busy);

  a_stage_busy :
  assert property (@(posedge clk_i) disable iff (off) stage_busy == busy);

  // COMPLETION
  a_result_busy :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> busy);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> open_q == 2'd1);

  a_result_kind :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> result_kind == CMPL_RESULT);

  a_sources :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> 32'(result_sources) <= M_MAX);

  a_duration :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> elapsed_q == expected_q);

  a_duration_due :
  assert property (@(posedge clk_i) disable iff (off)
    busy && elapsed_q == expected_q |-> result_valid);

  // SPECTRUM DUMP
  a_dump_start :
  assert property (@(posedge clk_i) disable iff (off) start && !busy |=> dump_start);

  a_dump_start_busy :
  assert property (@(posedge clk_i) disable iff (off) dump_start |-> busy && $past(start));

  a_dump_busy :
  assert property (@(posedge clk_i) disable iff (off) dump_valid |-> busy && dump_request);

  a_dump_last :
  assert property (@(posedge clk_i) disable iff (off) dump_valid && dump_last |=> !dump_valid);

  c_dump :
  cover property (@(posedge clk_i) disable iff (off) dump_valid && dump_last);

  c_sources :
  cover property (@(posedge clk_i) disable iff (off) result_valid && result_sources != '0);

  c_middle :
  cover property (@(posedge clk_i) disable iff (off) start && mid_size != '0);

  c_open :
  cover property (@(posedge clk_i) disable iff (off) start && !full_circle);

endmodule

bind fg_valley fg_valley_chk #(
  .M_MAX       (M_MAX),
  .SPEC_II     (SPEC_II),
  .PIPE_LATENCY(PIPE_LATENCY)
) u_fg_valley_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .start         (sub.start),
  .busy          (sub.busy),
  .full_circle   (sub.ctx.grid.full_circle),
  .az_count      (sub.ctx.grid.az_count),
  .el_count      (sub.ctx.grid.el_count),
  .mid_size      (sub.ctx.grid.mid_size),
  .fine_size     (sub.ctx.grid.fine_size),
  .stage_busy    (stat.stage_b_busy),
  .point_valid   (point.valid),
  .pval_valid    (pval.valid),
  .result_valid  (result.valid),
  .result_kind   (result.kind),
  .result_sources(result.record.sources),
  .dump_start    (dump.start),
  .dump_request  (dump.request),
  .dump_valid    (dump.valid),
  .dump_last     (dump.last)
);
