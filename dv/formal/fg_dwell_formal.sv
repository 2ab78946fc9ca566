// Proof harness for the descriptor queue and the dwell sequencer.
module fg_dwell_formal
  import fg_pkg::*;
#(
  parameter int unsigned N     = 10,
  parameter int unsigned M_MAX = 3
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic                      snap_valid_i,
  input logic       [  TIME_W-1:0] snap_stamp_i,
  input logic       [  TIME_W-1:0] next_time_i,
  input logic       [         3:0] snap_flags_i,
  input logic       [    N*32-1:0] snap_data_i,
  input dwell_cfg_t                next_set_i,
  input dwell_cfg_t                active_set_i,
  input logic       [        31:0] cycle_i,
  input logic                      push_valid_i,
  input desc_t                     push_desc_i,
  input logic                      retire_i,
  input logic                      late_ready_i,
  input logic       [PROFILES-1:0] profile_ok_i,
  input logic       [    N*32-1:0] cal_data_i,
  input logic                      cal_saturated_i
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;

  // UNITS UNDER PROOF
  fg_cfg_if cfg ();
  fg_snap_if #(.N(N)) snap ();
  fg_stat_if stat ();
  fg_push_if push ();
  fg_slot_if slot ();
  fg_take_if #(.N(N)) take ();
  fg_ctx_if closed ();
  fg_cmpl_if late ();
  fg_cal_if #(.N(N)) cal ();

  assign cfg.next_set        = next_set_i;
  assign cfg.active_set      = active_set_i;
  assign cfg.next_profile_ok = profile_ok_i;
  assign cfg.cycle           = cycle_i;
  assign cfg.set_armed       = 1'b0;
  assign cfg.ring_enable     = 1'b0;
  assign cfg.ring_base       = '0;
  assign cfg.ring_log2_size  = '0;
  assign cfg.ring_tail       = '0;
  assign cfg.dump_base       = '0;
  assign cfg.dump_stride     = '0;

  assign push.valid          = push_valid_i;
  assign push.desc           = push_desc_i;
  assign late.ready          = late_ready_i;

  // SNAPSHOT SOURCE
  // The ingest proof shows that beats are at least four clocks apart and
  // that snap.next_time holds the stamp of a beat for the three clocks
  // before it. Both are assumed here, and nothing else about the stream.
  localparam int unsigned SPACING = 4;

  logic [2:0]             quiet_q;  // clocks since the last beat, saturating
  logic [2:0][TIME_W-1:0] next_time_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= 3'(SPACING);
    end else if (snap_valid_i) begin
      quiet_q <= 3'd1;
    end else if (quiet_q != 3'(SPACING)) begin
      quiet_q <= quiet_q + 1'b1;
    end
    next_time_q <= {next_time_q[1:0], next_time_i};
  end

  always_comb begin
    if (snap_valid_i) begin
      assume (quiet_q == 3'(SPACING));
      assume (next_time_q[0] == snap_stamp_i);
      assume (next_time_q[1] == snap_stamp_i);
      assume (next_time_q[2] == snap_stamp_i);
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      snap.re[n] = snap_data_i[32*n+:SAMPLE_W];
      snap.im[n] = snap_data_i[32*n+16+:SAMPLE_W];
    end
  end

  assign snap.valid      = snap_valid_i;
  assign snap.time_stamp = snap_stamp_i;
  assign snap.next_time  = next_time_i;
  assign snap.gap        = snap_flags_i[0];
  assign snap.overrange  = snap_flags_i[1];
  assign snap.rate_drop  = snap_flags_i[2];
  assign snap.time_load  = snap_flags_i[3];

  fg_dwell #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_dwell (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .snap  (snap),
    .push  (push),
    .slot  (slot),
    .cfg   (cfg),
    .cal   (cal),
    .take  (take),
    .closed(closed),
    .late  (late),
    .stat  (stat)
  );

  // COUPLED BEATS
  // Calibration and coupling return every presented beat CAL_STAGES clocks
  // later, and the samples and saturation are left free.
  localparam int unsigned CAL_STAGES = CAL_LATENCY + COUPLE_LATENCY;

  logic [CAL_STAGES-1:0] cal_age_q;  // [k] a beat was presented k + 1 clocks ago

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cal_age_q <= '0;
    end else begin
      cal_age_q <= {cal_age_q[CAL_STAGES-2:0], snap_valid_i};
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      cal.re[n] = cal_data_i[32*n+:SAMPLE_W];
      cal.im[n] = cal_data_i[32*n+16+:SAMPLE_W];
    end
  end

  assign cal.valid     = cal_age_q[CAL_STAGES-1];
  assign cal.saturated = cal_saturated_i;

  // RECORD SLOT RESERVATION
  // Sequence numbers and the free count behave as in the record buffer. A
  // slot may be freed in any clock in which one is reserved.
  logic [SEQ_W-1:0] alloc_ptr_q;
  logic [ SLOT_W:0] free_count_q;
  logic             retire;

  assign retire = retire_i && free_count_q < (SLOT_W + 1)'(SLOTS);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      free_count_q <= (SLOT_W + 1)'(SLOTS);
    end else begin
      if (slot.alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (slot.alloc && !retire) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (retire && !slot.alloc) begin
        free_count_q <= free_count_q + 1'b1;
      end
    end
  end

  assign slot.next_seq   = alloc_ptr_q;
  assign slot.free       = free_count_q != '0;
  assign slot.free_count = free_count_q;

  // RESET AT THE FIRST CLOCK
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // The ingest presents nothing in the clock after reset.
  logic reset_q;

  always_ff @(posedge clk_i) begin
    reset_q <= !rst_ni;
  end

  always_comb begin
    if (reset_q || first_q) begin
      assume (!snap_valid_i);
    end
  end

  logic checking;

  assign checking = !first_q && rst_ni;

  // SEQUENCE POSITIONS
  // Queue entries hold consecutive sequence numbers ending just below the
  // next one to be reserved, so a position in the queue names its number.
  logic [SEQ_W-1:0] next_seq;

  assign next_seq = slot.next_seq + SEQ_W'(slot.alloc);

  function automatic logic [SEQ_W-1:0] seq_at(input logic [PTR_W-1:0] position);
    return next_seq - SEQ_W'(PTR_W'(u_dwell.tail_q - position));
  endfunction

  // Entries are checked by their place in the buffer, which keeps the
  // solver away from indexing the queue by a pointer.
  logic [DEPTH-1:0] held;  // drain to tail
  logic [DEPTH-1:0] drained;  // drain to head

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      held[i] = {1'b0, IDX_W'(IDX_W'(i) - u_dwell.drain_idx)} < PTR_W'(u_dwell.tail_q - u_dwell.drain_q);
      drained[i] = held[i] && !u_dwell.live[i];
    end
  end

  // TRACKED DESCRIPTOR
  // An arbitrary sequence number, fixed from the start, stands for every
  // accepted push at once. Its ghost flags restart when the number is
  // reserved again after the sequence wraps.
  logic [SEQ_W-1:0] track_q;

  always_ff @(posedge clk_i) begin
    track_q <= track_q;
  end

  logic accepted_q;
  logic started_q;
  logic rejected_q;
  logic late_out_q;
  logic closed_q;
  logic live;

  logic accept_track;
  logic start_track;
  logic reject_track;
  logic late_track;
  logic close_track;

  assign accept_track = u_dwell.push_accept && u_dwell.push_seq == track_q;
  assign start_track = u_dwell.start_now && u_dwell.head_entry.seq == track_q;
  assign reject_track = (u_dwell.remove_count != '0
                      && (track_q - u_dwell.head_entry.seq) < SEQ_W'(u_dwell.remove_count))
                     || (u_dwell.refuse_now && u_dwell.head_entry.seq == track_q);
  assign late_track = late.valid && late.ready && late.record.seq == track_q;
  assign close_track = closed.valid && closed.ctx.seq == track_q;

  assign live = accepted_q && !closed_q && !late_out_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      started_q  <= 1'b0;
      rejected_q <= 1'b0;
      late_out_q <= 1'b0;
      closed_q   <= 1'b0;
    end else if (accept_track) begin
      accepted_q <= 1'b1;
      started_q  <= 1'b0;
      rejected_q <= 1'b0;
      late_out_q <= 1'b0;
      closed_q   <= 1'b0;
    end else begin
      started_q  <= started_q | start_track;
      rejected_q <= rejected_q | reject_track;
      late_out_q <= late_out_q | late_track;
      closed_q   <= closed_q | close_track;
    end
  end

  // The record buffer never offers a number that is still in use.
  always_comb begin
    if (live) begin
      assume (next_seq != track_q);
    end
  end

  // Where the tracked descriptor is held
  logic in_live;
  logic in_drain;
  logic in_late;

  always_comb begin
    in_live  = 1'b0;
    in_drain = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (u_dwell.queue_q[i].seq == track_q) begin
        if (u_dwell.live[i]) begin
          in_live = 1'b1;
        end
        if (drained[i] && u_dwell.late_mark_q[i]) begin
          in_drain = 1'b1;
        end
      end
    end
  end

  assign in_late = u_dwell.late_valid_q && u_dwell.late_seq_q == track_q;

  // EXACTLY ONCE
  always_comb begin
    if (checking) begin
      a_accept_fresh : assert (!accept_track || !live);
      a_leave_once : assert (!(start_track || reject_track) || (live && !started_q && !rejected_q));
      a_start_or_reject : assert (!(start_track && reject_track));
      a_one_way : assert (!(live && started_q && rejected_q));
      a_late_once : assert (!late_track || (live && rejected_q));
      a_close_once : assert (!close_track || (live && started_q));
      a_queued : assert (!(live && !started_q && !rejected_q) || in_live);
      a_late_waiting : assert (!(live && rejected_q) || in_drain || in_late);
      a_queue_limit : assert (PTR_W'(push.level) <= PTR_W'(DEPTH));
    end
  end

  // ORDER
  // Late records leave in push order and the dwell that closes is the last
  // one started. Both are properties of the queue checker, whose ghost state
  // the invariants below use.
  logic [      6:0] late_age_q;  // pushes since the last late record was reserved
  logic [SEQ_W-1:0] run_seq_q;
  logic [SEQ_W-1:0] closing_seq_q;

  assign late_age_q    = u_dwell.u_dwell_queue_chk.late_age_q;
  assign run_seq_q     = u_dwell.u_dwell_queue_chk.run_seq_q;
  assign closing_seq_q = u_dwell.u_dwell_queue_chk.closing_seq_q;

  // STRENGTHENING FOR INDUCTION
  function automatic logic desc_in_range(input desc_t desc);
    return desc.snapshots >= LEN_W'(64) && desc.snapshots <= LEN_W'(65536)
        && desc.decim != '0 && desc.decim <= DECIM_W'(256);
  endfunction

  logic consecutive;
  logic live_unmarked;
  logic live_in_range;

  always_comb begin
    consecutive   = 1'b1;
    live_unmarked = 1'b1;
    live_in_range = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (held[i] && u_dwell.queue_q[i].seq
          != next_seq - SEQ_W'({1'b0, IDX_W'(u_dwell.tail_q[IDX_W-1:0] - IDX_W'(i) - 1'b1)}) - 1'b1) begin
        consecutive = 1'b0;
      end
      if (u_dwell.live[i] && u_dwell.late_mark_q[i]) begin
        live_unmarked = 1'b0;
      end
      if (u_dwell.live[i] && !desc_in_range(u_dwell.queue_q[i].desc)) begin
        live_in_range = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      a_response_state : assert (u_dwell.resp_valid_q == u_dwell.u_dwell_chk.push_valid_q);
      a_alloc_state :
      assert (u_dwell.alloc_q == (u_dwell.resp_valid_q && u_dwell.resp_q == PUSH_OK)
              && (!u_dwell.alloc_q || u_dwell.resp_seq_q == alloc_ptr_q));
      a_late_hold_state :
      assert (!u_dwell.u_dwell_chk.late_wait_q
              || (u_dwell.late_valid_q
                  && u_dwell.late_seq_q == u_dwell.u_dwell_chk.late_wait_seq_q));
      a_pointers :
      assert (PTR_W'(u_dwell.tail_q - u_dwell.drain_q) <= PTR_W'(DEPTH)
              && PTR_W'(u_dwell.tail_q - u_dwell.head_q)
              <= PTR_W'(u_dwell.tail_q - u_dwell.drain_q));
      a_consecutive : assert (consecutive);
      a_live_unmarked : assert (live_unmarked);
      a_live_in_range : assert (live_in_range);
      a_late_register_older :
      assert (
        !u_dwell.late_valid_q
        || (next_seq - u_dwell.late_seq_q) > SEQ_W'(PTR_W'(u_dwell.tail_q - u_dwell.drain_q)));
      a_written_next :
      assert (!u_dwell.u_dwell_chk.written_any_q
                               || u_dwell.u_dwell_chk.written_seq_q + 1'b1 == next_seq);
      a_consumed_next :
      assert (!u_dwell.u_dwell_chk.consumed_any_q
                                || u_dwell.u_dwell_chk.consumed_seq_q + 1'b1
                                == seq_at(
        u_dwell.head_q
      ));
      a_late_age_register :
      assert (!u_dwell.late_valid_q || (next_seq - u_dwell.late_seq_q) < SEQ_W'(late_age_q));
      a_late_age_queue :
      assert (SEQ_W'(PTR_W'(u_dwell.tail_q - u_dwell.drain_q)) < SEQ_W'(late_age_q));
      a_live_tracked : assert (!in_live || (live && !started_q && !rejected_q));
      a_drain_tracked : assert (!in_drain || (live && rejected_q && !started_q));
      a_late_register_tracked : assert (!in_late || (live && rejected_q));
    end
  end

  // SPAN ABSTRACTION
  // The induction jobs cut span_q and span_less_q free, because relating the
  // span to (L - 1) * D asks the solvers to prove a multiplier. The only fact
  // the queue relies on, a zero span while no dwell runs, is assumed there.
  // The progress job keeps the real span and checks that fact instead.
  always_comb begin
`ifdef PROGRESS
    if (checking) begin
      a_span_idle : assert (u_dwell.active_q || u_dwell.span_q == '0);
    end
`else
    if (!u_dwell.active_q) begin
      assume (u_dwell.span_q == '0);
    end
    assume (u_dwell.span_less_q == u_dwell.span_q - 1'b1);
`endif
  end

  // LATE CHECK
  // A late mark compares an entry with the bound of two clocks back. A beat
  // that can start a dwell finds that bound at or below its stamp, because
  // no dwell ran in the clock the bound was formed.
  logic [TIME_W-1:0] earliest_prev_q;
  logic              span_zero_q = 1'b0;  // the last clock saw span 0 or reset
  logic              span_zero_prev_q = 1'b0;

  always_ff @(posedge clk_i) begin
    earliest_prev_q  <= u_dwell.earliest_q;
    span_zero_q      <= !rst_ni || !u_dwell.active_q;
    span_zero_prev_q <= rst_ni && span_zero_q;
  end

  logic late_marks_match;

  always_comb begin
    late_marks_match = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (u_dwell.checked_q[i] && u_dwell.live[i]
          && u_dwell.late_q[i] != (u_dwell.queue_q[i].desc.start_time < earliest_prev_q)) begin
        late_marks_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      a_late_marks : assert (late_marks_match);
      a_bound_idle :
      assert (!span_zero_q || u_dwell.earliest_q == '0 || u_dwell.earliest_q == next_time_q[0]);
      a_bound_idle_prev :
      assert (!span_zero_prev_q || earliest_prev_q == '0 || earliest_prev_q == next_time_q[1]);
      a_idle_quiet : assert (u_dwell.active_q || quiet_q < 3'(SPACING - 1) || span_zero_q);
      a_idle_start :
      assert (u_dwell.active_q || quiet_q != 3'(SPACING) || reset_q || span_zero_prev_q);
    end
  end

  // RUNNING DWELL
  // Tied to the names of the committed sequencer and its checker. A closing
  // dwell's marks wait with its last beat for the calibrated samples, while
  // the next dwell may already have started.

  logic closing;

  assign closing = |u_dwell.u_dwell_chk.last_q;


  logic pipeline_match;
  logic pipeline_spaced;

  always_comb begin
    pipeline_match  = 1'b1;
    pipeline_spaced = 1'b1;
    for (int k = 0; k < CAL_STAGES; k++) begin
      if (u_dwell.u_dwell_chk.select_q[k]
          != u_dwell.mark_q[k].take
          || u_dwell.u_dwell_chk.first_q[k]
          != u_dwell.mark_q[k].first
          || u_dwell.u_dwell_chk.last_q[k]
          != u_dwell.mark_q[k].last) begin
        pipeline_match = 1'b0;
      end
      if ((u_dwell.u_dwell_chk.select_q[k] && !cal_age_q[k])
          || (u_dwell.u_dwell_chk.first_q[k] && !u_dwell.u_dwell_chk.select_q[k])
          || (u_dwell.u_dwell_chk.last_q[k] && !u_dwell.u_dwell_chk.select_q[k])) begin
        pipeline_match = 1'b0;
      end
      if (cal_age_q[k] && k < SPACING - 1 && quiet_q != 3'(k + 1)) begin
        pipeline_spaced = 1'b0;
      end
      for (int j = k + 1; j < CAL_STAGES; j++) begin
        if (j - k < SPACING && cal_age_q[k] && cal_age_q[j]) begin
          pipeline_spaced = 1'b0;
        end
      end
    end
    if (u_dwell.u_dwell_chk.select_q[CAL_STAGES] != u_dwell.take_valid_q
        || u_dwell.u_dwell_chk.first_q[CAL_STAGES] != u_dwell.take_first_q
        || u_dwell.u_dwell_chk.last_q[CAL_STAGES] != u_dwell.take_last_q
        || u_dwell.closed_valid_q != u_dwell.take_last_q
        || (u_dwell.take_last_q && !u_dwell.take_valid_q)) begin
      pipeline_match = 1'b0;
    end
  end

  // Takes in flight, split at the last take of a closing dwell
  localparam int unsigned COUNT_W = LEN_W + 3;  // no wrap in the sums below

  logic [COUNT_W-1:0] takes_closing;
  logic [COUNT_W-1:0] takes_running;
  logic [COUNT_W-1:0] takes_expected;

  always_comb begin
    logic seen_last;
    seen_last     = 1'b0;
    takes_closing = '0;
    takes_running = '0;
    for (int k = CAL_STAGES; k >= 0; k--) begin
      if (seen_last) begin
        takes_running = takes_running + COUNT_W'(u_dwell.u_dwell_chk.select_q[k]);
      end else begin
        takes_closing = takes_closing + COUNT_W'(u_dwell.u_dwell_chk.select_q[k]);
      end
      if (u_dwell.u_dwell_chk.last_q[k]) begin
        seen_last = 1'b1;
      end
    end
    if (!closing) begin
      takes_running = takes_closing + COUNT_W'(u_dwell.u_dwell_chk.take_count_q);
    end
    takes_expected = '0;
    if (u_dwell.active_q) begin
      takes_expected = COUNT_W'(u_dwell.entry_q.desc.snapshots) - COUNT_W'(u_dwell.takes_left_q);
    end
  end

  always_comb begin
    if (!first_q) begin
      a_takes_running : assert (takes_running == takes_expected);
      if (closing) begin
        a_takes_closing :
        assert (takes_closing + COUNT_W'(u_dwell.u_dwell_chk.take_count_q)
                                  == COUNT_W'(u_dwell.closing_q.desc.snapshots));
      end
      a_pipeline_match : assert (pipeline_match);
      a_cal_age : assert (cal_age_q == u_dwell.u_dwell_chk.valid_q[CAL_STAGES-1:0]);
      a_pipeline_spaced : assert (pipeline_spaced);
      a_model_active : assert (u_dwell.active_q == u_dwell.u_dwell_chk.model_active_q);
      if (u_dwell.active_q) begin
        a_model_left : assert (u_dwell.takes_left_q == u_dwell.u_dwell_chk.model_left_q);
        a_model_phase : assert (u_dwell.phase_q == u_dwell.u_dwell_chk.model_phase_q);
        a_model_decim : assert (u_dwell.entry_q.desc.decim == u_dwell.u_dwell_chk.model_decim_q);
        a_running_left :
        assert (u_dwell.takes_left_q != '0
                                 && u_dwell.takes_left_q < u_dwell.entry_q.desc.snapshots);
        a_running_in_range : assert (desc_in_range(u_dwell.entry_q.desc));
        a_running_first :
        assert (u_dwell.entry_q.desc.start_time == u_dwell.u_dwell_chk.first_stamp_q);
        a_running_seq : assert (u_dwell.entry_q.seq == run_seq_q);
      end
      if (closing) begin
        a_closing_in_range : assert (desc_in_range(u_dwell.closing_q.desc));
        a_closing_seq : assert (u_dwell.closing_q.seq == closing_seq_q);
        a_closing_first :
        assert (u_dwell.closing_q.desc.start_time == u_dwell.u_dwell_chk.closing_first_q);
        a_closing_last : assert (u_dwell.closing_q.end_time == u_dwell.u_dwell_chk.closing_last_q);
      end
      a_closed_register :
      assert (!u_dwell.closed_valid_q || u_dwell.closed_ctx_q.seq == closing_seq_q);
      a_running_started :
      assert (!(u_dwell.active_q && run_seq_q == track_q) || (live && started_q));
      a_closing_started : assert (!(closing && closing_seq_q == track_q) || (live && started_q));
      a_running_younger :
      assert (!(closing && u_dwell.active_q)
                                  || (next_seq - run_seq_q) < (next_seq - closing_seq_q));
      a_running_older :
      assert (!u_dwell.active_q
                                || (next_seq - run_seq_q)
                                > SEQ_W'(PTR_W'(u_dwell.tail_q - u_dwell.head_q)));
      a_closing_older :
      assert (!closing
                                || (next_seq - closing_seq_q)
                                > SEQ_W'(PTR_W'(u_dwell.tail_q - u_dwell.head_q)));
      a_running_tracked :
      assert (!(live && started_q)
                                  || (u_dwell.active_q && run_seq_q == track_q)
                                  || (closing && closing_seq_q == track_q));
    end
  end

  // RECORD SLOTS
  // A descriptor that has not completed holds its record slot, so the record
  // buffer reserves at most SLOTS numbers from the oldest such one on.
  always_comb begin
    if (u_dwell.late_valid_q) begin
      assume (next_seq - u_dwell.late_seq_q <= SEQ_W'(SLOTS));
    end
    if (u_dwell.active_q) begin
      assume (next_seq - run_seq_q <= SEQ_W'(SLOTS));
    end
    if (closing) begin
      assume (next_seq - closing_seq_q <= SEQ_W'(SLOTS));
    end
  end

`ifdef PROGRESS
  // PROGRESS ENVIRONMENT
  // No PPS load, so stamps count up by one per beat and the time never wraps.
  // Dwells are short and decimate by at most two, which keeps the span in
  // the narrow time of the small package and its products simple for the
  // solvers.
  localparam int unsigned MAX_SNAPSHOTS = 66;
  localparam int unsigned MAX_DECIM = 2;

  logic [TIME_W-1:0] count_q;  // stamp of the next beat

  always_ff @(posedge clk_i) begin
    if (snap_valid_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_comb begin
    assume (!count_q[TIME_W-1]);
    assume (!snap_flags_i[3]);
    assume (next_time_i == count_q + TIME_W'(snap_valid_i));
    if (snap_valid_i) begin
      assume (snap_stamp_i == count_q);
    end
    if (push_valid_i) begin
      assume (push_desc_i.snapshots <= LEN_W'(MAX_SNAPSHOTS));
      assume (push_desc_i.decim <= DECIM_W'(MAX_DECIM));
    end
  end

  // Span of the running dwell, for induction. Decimation is 1 or 2 here, so
  // the products stay simple for the solvers.
  localparam int unsigned SPAN_W = LEN_W - 1 + DECIM_W;
  localparam int unsigned SPLIT = (LEN_W - 1) / 2;

  logic [SPAN_W-1:0] span_left;  // beats up to the last take

  assign span_left = SPAN_W'(u_dwell.takes_left_q - 1'b1) * SPAN_W'(u_dwell.entry_q.desc.decim)
                   + SPAN_W'(u_dwell.phase_q) + 1'b1;

  always_comb begin
    if (!first_q) begin
      a_span_less : assert (u_dwell.span_less_q == u_dwell.span_q - 1'b1);
      a_span_loading :
      assert (!(u_dwell.span_load_q || u_dwell.span_add_q)
              || (u_dwell.active_q && u_dwell.span_q == '0 && quiet_q < 3'(SPACING - 1)
                  && u_dwell.takes_left_q == u_dwell.entry_q.desc.snapshots - 1'b1
                  && u_dwell.phase_q == DECIM_W'(u_dwell.entry_q.desc.decim - 1'b1)));
      a_span_parts :
      assert (!u_dwell.span_add_q
              || (SPAN_W'(u_dwell.span_low_q)
                  == SPAN_W'(u_dwell.takes_left_q[SPLIT-1:0]) * SPAN_W'(u_dwell.entry_q.desc.decim)
                  && SPAN_W'(u_dwell.span_high_q)
                  == SPAN_W'(u_dwell.takes_left_q[LEN_W-2:SPLIT])
                  * SPAN_W'(u_dwell.entry_q.desc.decim)));
      a_span_running :
      assert (!u_dwell.active_q || u_dwell.span_load_q || u_dwell.span_add_q
              || u_dwell.span_q == span_left);
      a_since_load :
      assert (u_dwell.span_load_q == (u_dwell.u_dwell_queue_chk.since_start_q == 3'd1));
      a_since_add :
      assert (u_dwell.span_add_q == (u_dwell.u_dwell_queue_chk.since_start_q == 3'd2));
      a_since_quiet :
      assert (u_dwell.u_dwell_queue_chk.since_start_q >= 3'(SPACING)
              || (u_dwell.active_q && quiet_q == u_dwell.u_dwell_queue_chk.since_start_q));
      a_running_short :
      assert (!u_dwell.active_q || (u_dwell.entry_q.desc.snapshots <= LEN_W'(MAX_SNAPSHOTS)
                                    && u_dwell.entry_q.desc.decim <= DECIM_W'(MAX_DECIM)));
    end
  end

  logic queued_short;

  always_comb begin
    queued_short = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (held[i] && (u_dwell.queue_q[i].desc.snapshots > LEN_W'(MAX_SNAPSHOTS)
                      || u_dwell.queue_q[i].desc.decim > DECIM_W'(MAX_DECIM))) begin
        queued_short = 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      a_queued_short : assert (queued_short);
      a_wait_count :
      assert (!u_dwell.u_dwell_queue_chk.wait_valid_q
              || u_dwell.u_dwell_queue_chk.wait_first_q
              + u_dwell.u_dwell_queue_chk.wait_beats_q + 1'b1 == count_q);
      a_wait_first :
      assert (!u_dwell.u_dwell_queue_chk.wait_valid_q
              || u_dwell.u_dwell_queue_chk.wait_first_q < count_q);
    end
  end

  always_comb begin
    if (checking) begin
      c_start_after_wait :
      cover (u_dwell.start_now && u_dwell.u_dwell_queue_chk.wait_same
             && u_dwell.u_dwell_queue_chk.wait_beats_q >= TIME_W'(2));
      c_late_while_running : cover (stat.late_event && u_dwell.active_q);
    end
  end

`endif
  // REACHABILITY
  always_comb begin
    if (checking) begin
      c_late_record : cover (late.valid && late.ready);
      c_two_late : cover (stat.late_event && stat.late_count == 5'd2);
      c_queue_full : cover (push.level == 5'(DEPTH));
      c_take : cover (take.valid && take.first);
    end
  end

endmodule
