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
  input logic             stream,
  input logic             export_ahead,
  input logic             export_take,
  input logic             export_header,
  input logic             export_entry,
  input logic             export_last
);

  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned DECIDE = 8 + $clog2(N);
  localparam int unsigned START = DECIDE + 3;
  localparam int unsigned CLOSE_GAP = START + ENTRIES + 1;
  localparam int unsigned HEADER = 2;  // take to header_valid
  localparam int unsigned ENTRY_W = $clog2(ENTRIES + 1);

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // Independent count of the handoff delay
  logic [DECIDE:1] close_shadow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_shadow_q <= '0;
    end else begin
      close_shadow_q <= {close_shadow_q[DECIDE-1:1], vec_valid & vec_last};
    end
  end

  // Independent count of the start delay. It is reset with the design, where
  // $past(decide && mat_ready, 3) would read clocks from before a reset.
  logic [3:1] start_shadow_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_shadow_q <= '0;
    end else begin
      start_shadow_q <= {start_shadow_q[2:1], decide && mat_ready};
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

  // Independent count of the export entries still due after a header
  logic [HEADER:1]    take_shadow_q;
  logic [ENTRY_W-1:0] entries_due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      take_shadow_q <= '0;
      entries_due_q <= '0;
    end else begin
      take_shadow_q <= {take_shadow_q[HEADER-1:1], export_take};
      if (take_shadow_q[HEADER]) begin
        entries_due_q <= ENTRY_W'(ENTRIES);
      end else if (entries_due_q != '0) begin
        entries_due_q <= entries_due_q - 1'b1;
      end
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
  assert property (@(posedge clk_i) disable iff (off) mat_start |-> start_shadow_q[3]);

  a_refuse_source :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_push == (close_shadow_q[DECIDE] && !mat_ready));

  // STREAM
  a_stream_length :
  assert property (@(posedge clk_i) disable iff (off)
    mat_start |=> mat_valid [* ENTRIES] ##1 !mat_valid);

  a_stream_opens :
  assert property (@(posedge clk_i) disable iff (off) $rose(mat_valid) |-> $past(mat_start));

  // The header is read from the context register, so no other dwell may
  // close between the last beat and the header.
  a_context_held :
  assert property (@(posedge clk_i) disable iff (off)
    vec_valid && vec_last |=> !closed_valid [* DECIDE + HEADER]);

  // EXPORT TAP
  a_ahead_time :
  assert property (@(posedge clk_i) disable iff (off) export_ahead |=> decide);

  a_ahead_source :
  assert property (@(posedge clk_i) disable iff (off) decide |-> $past(export_ahead));

  a_ahead_only :
  assert property (@(posedge clk_i) disable iff (off) export_ahead == close_shadow_q[DECIDE-1]);

  a_take_source :
  assert property (@(posedge clk_i) disable iff (off) export_take == (decide && mat_ready));

  a_take_ahead :
  assert property (@(posedge clk_i) disable iff (off) export_take |-> $past(export_ahead));

  a_take_start :
  assert property (@(posedge clk_i) disable iff (off) export_take |-> ##3 mat_start);

  a_header_time :
  assert property (@(posedge clk_i) disable iff (off) export_header == take_shadow_q[HEADER]);

  a_header_first :
  assert property (@(posedge clk_i) disable iff (off)
    export_header |=> export_entry && entries_due_q == ENTRY_W'(ENTRIES));

  a_entry_run :
  assert property (@(posedge clk_i) disable iff (off) export_entry == (entries_due_q != '0));

  a_entry_last :
  assert property (@(posedge clk_i) disable iff (off)
    export_last == (entries_due_q == ENTRY_W'(1)));

  a_entry_alone :
  assert property (@(posedge clk_i) disable iff (off)
    export_take |-> entries_due_q == '0 && take_shadow_q == '0);

  // RESET
  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |=> !mat_start && !mat_valid && !overrun_valid);

  a_reset_tap :
  assert property (@(posedge clk_i)
    !rst_ni |=> !export_ahead && !export_take && !export_header && !export_entry);

  // COVER
  c_refuse :
  cover property (@(posedge clk_i) disable iff (off) overrun_push);

  c_start :
  cover property (@(posedge clk_i) disable iff (off) mat_start);

  c_export_refused :
  cover property (@(posedge clk_i) disable iff (off) export_ahead ##1 !export_take);

  c_export_last :
  cover property (@(posedge clk_i) disable iff (off) export_last);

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
  .stream        (stream_q),
  .export_ahead  (cov_export.ahead),
  .export_take   (cov_export.take),
  .export_header (cov_export.header_valid),
  .export_entry  (cov_export.entry_valid),
  .export_last   (cov_export.entry_last)
);
