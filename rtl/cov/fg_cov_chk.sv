// Handoff, stream and completion properties of the covariance unit.
module fg_cov_chk
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             vec_valid,
  input logic             vec_first,
  input logic             vec_last,
  input logic             vec_bank,
  input logic             closed_valid,
  input logic             mat_ready,
  input logic             mat_start,
  input logic             mat_valid,
  input logic             overrun_valid,
  input logic             overrun_push,
  input logic             decide,
  input logic             close_bank,
  input logic             stream
);

  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned DECIDE = 8 + $clog2(N);
  localparam int unsigned START = DECIDE + 3;
  localparam int unsigned CLOSE_GAP = START + ENTRIES + 1;

  // Attempts are also cut in the clock after reset, where the synchronous reset
  // acts while the driven reset may already be released.
  logic rst_q;
  logic off;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  assign off = !rst_ni || !rst_q;

  // Independent count of the handoff delay
  logic [DECIDE:1] close_shadow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_shadow_q <= '0;
    end else begin
      close_shadow_q <= {close_shadow_q[DECIDE-1:1], vec_valid & vec_last};
    end
  end

  // Context of the closing dwell must arrive ahead of its last beat.
  logic closed_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      closed_seen_q <= 1'b0;
    end else if (vec_valid && vec_last) begin
      closed_seen_q <= 1'b0;
    end else if (closed_valid) begin
      closed_seen_q <= 1'b1;
    end
  end

  // INPUT RULES
  a_beat_spacing :
  assert property (@(posedge clk_i) disable iff (off) vec_valid |=> !vec_valid [* 3]);

  a_closed_first :
  assert property (@(posedge clk_i) disable iff (off) vec_valid && vec_last |-> closed_seen_q);

  a_close_gap :
  assert property (@(posedge clk_i) disable iff (off)
    vec_valid && vec_last |=> !(vec_valid && vec_last) [* CLOSE_GAP]);

  a_bank_free :
  assert property (@(posedge clk_i) disable iff (off)
    vec_valid && vec_first && stream |-> vec_bank != close_bank);

  // HANDOFF
  a_handoff_time :
  assert property (@(posedge clk_i) disable iff (off) vec_valid && vec_last |-> ##DECIDE decide);

  a_decide_source :
  assert property (@(posedge clk_i) disable iff (off) decide |-> close_shadow_q[DECIDE]);

  a_start_time :
  assert property (@(posedge clk_i) disable iff (off) decide && mat_ready |-> ##3 mat_start);

  a_start_source :
  assert property (@(posedge clk_i) disable iff (off) mat_start |-> $past(decide && mat_ready, 3));

  a_refuse_source :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_push == (close_shadow_q[DECIDE] && !mat_ready));

  // STREAM
  a_stream_length :
  assert property (@(posedge clk_i) disable iff (off)
    mat_start |=> mat_valid [* ENTRIES] ##1 !mat_valid);

  a_stream_opens :
  assert property (@(posedge clk_i) disable iff (off) $rose(mat_valid) |-> $past(mat_start));

  // RESET
  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |=> !mat_start && !mat_valid && !overrun_valid);

  // COVER
  c_refuse :
  cover property (@(posedge clk_i) disable iff (off) overrun_push);

  c_start :
  cover property (@(posedge clk_i) disable iff (off) mat_start);

endmodule

bind fg_cov fg_cov_chk #(
  .N(N)
) u_fg_cov_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .vec_valid     (vec.valid),
  .vec_first     (vec.first),
  .vec_last      (vec.last),
  .vec_bank      (vec.bank),
  .closed_valid  (closed.valid),
  .mat_ready     (mat.ready),
  .mat_start     (mat.start),
  .mat_valid     (mat.valid),
  .overrun_valid (overrun.valid),
  .overrun_push  (refuse),
  .decide        (decide),
  .close_bank    (close_bank_q),
  .stream        (stream_q)
);
