// Assertions on the descriptor queue, dwell starts and snapshot takes.
module fg_dwell_chk
  import fg_pkg::*;
#(
  parameter int unsigned PTR_W        = 5,
  parameter int unsigned TAKE_LATENCY = 8
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     snap_valid,
  input logic       [ TIME_W-1:0] snap_stamp,
  input logic       [ TIME_W-1:0] snap_next_time,
  input logic                     start_now,
  input logic                     refuse_now,
  input logic                     head_profile_ok,
  input logic       [  SEQ_W-1:0] head_seq,
  input logic       [ TIME_W-1:0] head_start,
  input logic       [  LEN_W-1:0] head_snapshots,
  input logic       [DECIM_W-1:0] head_decim,
  input logic       [  PTR_W-1:0] drain_ptr,
  input logic       [  PTR_W-1:0] head_ptr,
  input logic       [  PTR_W-1:0] tail_ptr,
  input logic       [  PTR_W-1:0] remove_count,
  input logic                     push_valid,
  input logic                     push_accept,
  input logic                     push_track,
  input logic                     push_dump,
  input logic       [  SEQ_W-1:0] push_seq,
  input logic                     resp_valid,
  input push_resp_e               resp,
  input logic       [  SEQ_W-1:0] resp_seq,
  input logic                     slot_alloc,
  input logic       [  SEQ_W-1:0] slot_next_seq,
  input logic                     take_valid,
  input logic                     take_first,
  input logic                     take_last,
  input logic                     closed_valid,
  input logic       [ TIME_W-1:0] closed_start,
  input logic       [ TIME_W-1:0] closed_end,
  input logic       [  LEN_W-1:0] closed_snapshots,
  input logic       [  SEQ_W-1:0] closed_seq,
  input logic                     late_valid,
  input logic                     late_ready,
  input logic       [  SEQ_W-1:0] late_seq,
  input cmpl_kind_e               late_kind,
  input logic       [ FLAG_W-1:0] late_flags,
  input logic                     apply,
  input logic                     profile_event,
  input logic                     cal_valid
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;

  logic [PTR_W-1:0] consume_count;

  assign consume_count = remove_count + PTR_W'(start_now) + PTR_W'(refuse_now);

  // TAKE MODEL
  logic                    model_active_q;
  logic [       LEN_W-1:0] model_left_q;
  logic [     DECIM_W-1:0] model_phase_q;
  logic [     DECIM_W-1:0] model_decim_q;
  logic                    model_select;
  logic                    model_last;
  logic [TAKE_LATENCY-1:0] valid_q;  // delay lines to the take output
  logic [TAKE_LATENCY-1:0] select_q;
  logic [TAKE_LATENCY-1:0] last_q;
  logic [TAKE_LATENCY-1:0] first_q;

  assign model_select = snap_valid && (start_now || (model_active_q && model_phase_q == '0));
  assign model_last   = snap_valid && model_active_q && model_phase_q == '0
                      && model_left_q == LEN_W'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      model_active_q <= 1'b0;
      model_left_q   <= '0;
      model_phase_q  <= '0;
      model_decim_q  <= '0;
      valid_q        <= '0;
      select_q       <= '0;
      last_q         <= '0;
      first_q        <= '0;
    end else begin
      valid_q  <= {valid_q[TAKE_LATENCY-2:0], snap_valid};
      select_q <= {select_q[TAKE_LATENCY-2:0], model_select};
      last_q   <= {last_q[TAKE_LATENCY-2:0], model_last};
      first_q  <= {first_q[TAKE_LATENCY-2:0], start_now};
      if (start_now) begin
        model_active_q <= 1'b1;
        model_left_q   <= head_snapshots - 1'b1;
        model_phase_q  <= head_decim - 1'b1;
        model_decim_q  <= head_decim;
      end else if (snap_valid && model_active_q) begin
        if (model_phase_q == '0) begin
          model_left_q   <= model_left_q - 1'b1;
          model_phase_q  <= model_decim_q - 1'b1;
          model_active_q <= model_left_q != LEN_W'(1);
        end else begin
          model_phase_q <= model_phase_q - 1'b1;
        end
      end
    end
  end

  // DWELL BOOKKEEPING
  // The stamps of a dwell are parked at its last take, because the next dwell
  // can start before that take leaves the coupling correction.
  logic [TIME_W-1:0] first_stamp_q;
  logic [TIME_W-1:0] closing_first_q;
  logic [TIME_W-1:0] closing_last_q;
  logic [LEN_W:0]    take_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_stamp_q   <= '0;
      closing_first_q <= '0;
      closing_last_q  <= '0;
      take_count_q    <= '0;
    end else begin
      if (start_now) begin
        first_stamp_q <= snap_stamp;
      end
      if (model_last) begin
        closing_first_q <= first_stamp_q;
        closing_last_q  <= snap_stamp;
      end
      if (take_valid) begin
        take_count_q <= take_last ? '0 : take_count_q + 1'b1;
      end
    end
  end

  // QUEUE ORDER
  logic             written_any_q;
  logic [SEQ_W-1:0] written_seq_q;
  logic             consumed_any_q;
  logic [SEQ_W-1:0] consumed_seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_any_q  <= 1'b0;
      written_seq_q  <= '0;
      consumed_any_q <= 1'b0;
      consumed_seq_q <= '0;
    end else begin
      if (push_accept) begin
        written_any_q <= 1'b1;
        written_seq_q <= push_seq;
      end
      if (consume_count != '0) begin
        consumed_any_q <= 1'b1;
        consumed_seq_q <= head_seq + SEQ_W'(consume_count) - 1'b1;
      end
    end
  end

  // RESPONSE TIMING
  logic push_valid_q;
  logic running_q;  // out of reset in the previous clock
  logic refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
      running_q    <= 1'b0;
      refused_q    <= 1'b0;
    end else begin
      push_valid_q <= push_valid;
      running_q    <= 1'b1;
      refused_q    <= refuse_now;
    end
  end

  // PROOF PROPERTIES
  a_written_in_order :
  assert property (@(posedge clk_i)
    !rst_ni || !push_accept || !written_any_q || push_seq == written_seq_q + 1'b1);

  a_track_without_dump :
  assert property (@(posedge clk_i) !rst_ni || !push_accept || !(push_track && push_dump));

  a_consumed_in_order :
  assert property (@(posedge clk_i)
    !rst_ni || consume_count == '0 || !consumed_any_q || head_seq == consumed_seq_q + 1'b1);

  a_queue_bounds :
  assert property (@(posedge clk_i)
    !rst_ni || (PTR_W'(tail_ptr - drain_ptr) <= PTR_W'(DEPTH)
                && PTR_W'(tail_ptr - head_ptr) <= PTR_W'(tail_ptr - drain_ptr)));

  a_consume_live :
  assert property (@(posedge clk_i) !rst_ni || consume_count <= PTR_W'(tail_ptr - head_ptr));

  a_start_on_stamp :
  assert property (@(posedge clk_i) !rst_ni || !start_now || head_start == snap_stamp);

  // The head that starts was compared against its own stamp, so it is never
  // in the late run of the same clock.
  a_start_without_removal :
  assert property (@(posedge clk_i) !rst_ni || !(start_now || refuse_now) || remove_count == '0);

  a_start_when_idle :
  assert property (@(posedge clk_i) !rst_ni || !(start_now || refuse_now) || !model_active_q);

  // A head on its own beat with no dwell running starts or is refused in that
  // clock, by its profile bit alone.
  a_start_when_due :
  assert property (@(posedge clk_i)
    !rst_ni || !(snap_valid && !model_active_q && head_ptr != tail_ptr && head_start == snap_stamp)
    || (start_now == head_profile_ok && refuse_now == !head_profile_ok));

  a_refuse_on_stamp :
  assert property (@(posedge clk_i) !rst_ni || !refuse_now || head_start == snap_stamp);

  // A refused dwell applies no set, and its event follows one clock later.
  a_apply_on_start :
  assert property (@(posedge clk_i) !rst_ni || apply == start_now);

  a_profile_event :
  assert property (@(posedge clk_i) !rst_ni || !running_q || profile_event == refused_q);

  a_late_record_kind :
  assert property (@(posedge clk_i)
    !rst_ni || !late_valid
    || (late_kind == CMPL_LATE && late_flags == (FLAG_W'(1) << FLAG_LATE))
    || (late_kind == CMPL_PROFILE && late_flags == (FLAG_W'(1) << FLAG_PROFILE)));

  a_take_per_selected_beat :
  assert property (@(posedge clk_i)
    !rst_ni || (take_valid == select_q[TAKE_LATENCY-1] && take_first == first_q[TAKE_LATENCY-1]
                && take_last == last_q[TAKE_LATENCY-1]));

  // Every presented beat returns calibrated and coupled, one clock ahead of
  // the take.
  a_cal_aligned :
  assert property (@(posedge clk_i) !rst_ni || cal_valid == valid_q[TAKE_LATENCY-2]);

  // The closing context has one place, so no last take may be marked while
  // another still waits for its coupled beat.
  logic [TAKE_LATENCY-1:0] lasts_waiting;

  assign lasts_waiting = {last_q[TAKE_LATENCY-2:0], model_last};

  a_one_closing :
  assert property (@(posedge clk_i)
    !rst_ni || (lasts_waiting & (lasts_waiting - 1'b1)) == '0);

  a_closed_with_last :
  assert property (@(posedge clk_i) !rst_ni || closed_valid == (take_valid && take_last));

  a_closed_times :
  assert property (@(posedge clk_i)
    !rst_ni || !closed_valid
    || (closed_start == closing_first_q && closed_end == closing_last_q));

  a_take_count :
  assert property (@(posedge clk_i)
    !rst_ni || !closed_valid || take_count_q + 1'b1 == {1'b0, closed_snapshots});

  a_response_timing :
  assert property (@(posedge clk_i) !rst_ni || resp_valid == push_valid_q);

  a_alloc_with_accept :
  assert property (@(posedge clk_i) !rst_ni || slot_alloc == (resp_valid && resp == PUSH_OK));

  a_alloc_seq :
  assert property (@(posedge clk_i) !rst_ni || !slot_alloc || slot_next_seq == resp_seq);

  // HANDSHAKE AND PROGRESS
  logic             late_wait_q;
  logic [SEQ_W-1:0] late_wait_seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_wait_q     <= 1'b0;
      late_wait_seq_q <= '0;
    end else begin
      late_wait_q     <= late_valid && !late_ready;
      late_wait_seq_q <= late_seq;
    end
  end

  a_late_hold :
  assert property (@(posedge clk_i)
    !rst_ni || !late_wait_q || (late_valid && late_seq == late_wait_seq_q));

`ifndef FORMAL
  // LATE REMOVAL BOUND
  // A head that is late by the rule of the specification, its start time
  // below the coming stamp plus the beats still to come in the running dwell,
  // leaves the live queue within LATE_BOUND clocks. Three of them are the
  // stages of the late check, and two more cover the clocks after a start in
  // which the span of the new dwell is not yet loaded. With a_start_when_due
  // this bounds the wait of every head whose beat has come.
  localparam int unsigned LATE_BOUND = 5;

  logic [TIME_W-1:0] model_span;
  logic              head_late;
  logic [       2:0] overdue_q;  // clocks the head has been late

  always_comb begin
    model_span = '0;
    if (model_active_q) begin
      model_span = TIME_W'(model_phase_q) + 1'b1
                 + TIME_W'(model_left_q - 1'b1) * TIME_W'(model_decim_q)
                 - TIME_W'(snap_valid);
    end
  end

  assign head_late = head_ptr != tail_ptr && head_start < snap_next_time + model_span;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || consume_count != '0 || !head_late) begin
      overdue_q <= '0;
    end else if (overdue_q != '1) begin
      overdue_q <= overdue_q + 1'b1;
    end
  end

  a_late_removed :
  assert property (@(posedge clk_i) !rst_ni || overdue_q < 3'(LATE_BOUND));
`endif

endmodule

bind fg_dwell fg_dwell_chk #(
  .PTR_W       (PTR_W),
  .TAKE_LATENCY(MARK_DELAY + 1)
) u_dwell_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .snap_valid      (snap.valid),
  .snap_stamp      (snap.time_stamp),
  .snap_next_time  (snap.next_time),
  .start_now       (start_now),
  .refuse_now      (refuse_now),
  .head_profile_ok (profile_ok),
  .head_seq        (head_entry.seq),
  .head_start      (head_entry.desc.start_time),
  .head_snapshots  (head_entry.desc.snapshots),
  .head_decim      (head_entry.desc.decim),
  .drain_ptr       (drain_q),
  .head_ptr        (head_q),
  .tail_ptr        (tail_q),
  .remove_count    (remove_count),
  .push_valid      (push.valid),
  .push_accept     (push_accept),
  .push_track      (push.desc.track),
  .push_dump       (push.desc.dump),
  .push_seq        (push_seq),
  .resp_valid      (push.resp_valid),
  .resp            (push.resp),
  .resp_seq        (push.resp_seq),
  .slot_alloc      (slot.alloc),
  .slot_next_seq   (slot.next_seq),
  .take_valid      (take.valid),
  .take_first      (take.first),
  .take_last       (take.last),
  .closed_valid    (closed.valid),
  .closed_start    (closed.ctx.desc.start_time),
  .closed_end      (closed.ctx.end_time),
  .closed_snapshots(closed.ctx.desc.snapshots),
  .closed_seq      (closed.ctx.seq),
  .late_valid      (late.valid),
  .late_ready      (late.ready),
  .late_seq        (late.record.seq),
  .late_kind       (late.kind),
  .late_flags      (late.record.flags),
  .apply           (cfg.apply),
  .profile_event   (stat.profile_event),
  .cal_valid       (cal.valid)
);
