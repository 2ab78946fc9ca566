// Descriptor queue and dwell sequencer.
module fg_dwell
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input logic            clk_i,
  input logic            rst_ni,
        fg_snap_if.dst   snap,
        fg_push_if.dst   push,
        fg_slot_if.src   slot,
        fg_cfg_if.unit   cfg,
        fg_cal_if.dst    cal,
        fg_take_if.src   take,
        fg_ctx_if.src    closed,
        fg_cmpl_if.src   late,
        fg_stat_if.dwell stat
);

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned COUNT_W = LEN_W - 1;  // L - 1
  localparam int unsigned SPLIT = COUNT_W / 2;
  localparam int unsigned PART_W = SPLIT + DECIM_W;
  localparam int unsigned SPAN_W = COUNT_W + DECIM_W;
  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned MARK_DELAY = CAL_LATENCY + COUPLE_LATENCY;  // snap.valid to cal.valid

  // DESCRIPTOR LIMITS
  localparam int unsigned MIN_SNAPSHOTS = 64;
  localparam int unsigned MAX_SNAPSHOTS = 65536;
  localparam int unsigned MAX_DECIM = 256;
  localparam int unsigned MIN_SWEEPS = 2;
  localparam int unsigned MAX_SWEEPS = 8;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    desc_t            desc;
  } entry_t;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  // Marks that wait with a beat for its calibration and coupling correction
  typedef struct packed {
    logic take;
    logic first;
    logic last;
    logic bank;
    logic in_dwell;  // from the start beat to the last take
  } mark_t;

  function automatic logic [DEPTH-1:0] span_mask(input logic [IDX_W-1:0] from,
                                                 input logic [PTR_W-1:0] count);
    logic [DEPTH-1:0] mask;
    logic [IDX_W-1:0] offset;
    for (int i = 0; i < DEPTH; i++) begin
      offset  = IDX_W'(i) - from;
      mask[i] = {1'b0, offset} < count;
    end
    return mask;
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input sample_t value);
    return value[SAMPLE_W-1] ? MAG_W'(-$signed({value[SAMPLE_W-1], value})) : MAG_W'(value);
  endfunction

  // QUEUE STATE
  // Entries between drain and head are rejected or started and wait only for
  // their late record. Entries between head and tail are live.
  entry_t             queue_q     [DEPTH];
  logic   [DEPTH-1:0] late_mark_q;  // rejected, waits for its record
  logic   [DEPTH-1:0] profile_mark_q;  // refused at start by the profile check
  logic   [PTR_W-1:0] drain_q;
  logic   [PTR_W-1:0] head_q;
  logic   [PTR_W-1:0] tail_q;
  logic   [IDX_W-1:0] head_idx;
  logic   [IDX_W-1:0] drain_idx;
  logic   [DEPTH-1:0] live;
  entry_t             head_entry;

  assign head_idx   = head_q[IDX_W-1:0];
  assign drain_idx  = drain_q[IDX_W-1:0];
  assign live       = span_mask(head_idx, tail_q - head_q);
  assign head_entry = queue_q[head_idx];

  // PUSH CHECKS
  logic                        push_range_ok;
  logic                        push_full;
  logic                        push_slot_ok;
  logic                        push_accept;
  logic       [     SEQ_W-1:0] push_seq;
  push_resp_e                  push_resp;
  logic                        alloc_q;
  logic                        resp_valid_q;
  push_resp_e                  resp_q;
  logic       [     SEQ_W-1:0] resp_seq_q;

  always_comb begin
    push_range_ok = 1'b1;
    if (push.desc.snapshots < LEN_W'(MIN_SNAPSHOTS)
        || push.desc.snapshots > LEN_W'(MAX_SNAPSHOTS)) begin
      push_range_ok = 1'b0;
    end
    if (push.desc.decim == '0 || push.desc.decim > DECIM_W'(MAX_DECIM)) begin
      push_range_ok = 1'b0;
    end
    if (push.desc.sweeps < SWEEP_W'(MIN_SWEEPS) || push.desc.sweeps > SWEEP_W'(MAX_SWEEPS)) begin
      push_range_ok = 1'b0;
    end
    if (push.desc.sources > SRC_W'(M_MAX)) begin
      push_range_ok = 1'b0;
    end
    if (!cfg.next_profile_ok[push.desc.profile]) begin
      push_range_ok = 1'b0;
    end
    if (push.desc.track && push.desc.dump) begin
      push_range_ok = 1'b0;
    end
  end

  // The slot and sequence number of an accept in the previous clock are
  // taken by the record buffer only now, so both are corrected here.
  assign push_full    = (tail_q - drain_q) == PTR_W'(DEPTH);
  assign push_slot_ok = slot.free & (!alloc_q || slot.free_count > (SLOT_W + 1)'(1));
  assign push_seq     = slot.next_seq + SEQ_W'(alloc_q);
  assign push_accept  = push.valid & ~push_full & push_slot_ok & push_range_ok;

  always_comb begin
    if (push_full) begin
      push_resp = PUSH_FULL;
    end else if (!push_slot_ok) begin
      push_resp = PUSH_NO_SLOT;
    end else if (!push_range_ok) begin
      push_resp = PUSH_RANGE;
    end else begin
      push_resp = PUSH_OK;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q      <= 1'b0;
      resp_valid_q <= 1'b0;
      resp_q       <= PUSH_OK;
      resp_seq_q   <= '0;
    end else begin
      alloc_q      <= push_accept;
      resp_valid_q <= push.valid;
      if (push.valid) begin
        resp_q     <= push_resp;
        resp_seq_q <= push_seq;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accept) begin
      queue_q[tail_q[IDX_W-1:0]] <= '{seq: push_seq, desc: push.desc};
    end
  end

  // DWELL STATE
  logic                 active_q;
  logic                 profile_ok;  // the head's profile passes the check in the next set
  logic                 start_ready;
  logic                 start_match;
  logic                 start_now;
  logic                 refuse_now;
  logic                 take_now;
  logic                 last_now;
  logic   [  LEN_W-1:0] takes_left_q;  // after the current take
  logic   [DECIM_W-1:0] phase_q;  // beats to skip before the next take
  logic   [ SPAN_W-1:0] span_q;  // beats up to the last take
  logic   [ SPAN_W-1:0] span_less_q;  // span_q - 1
  logic   [ SPAN_W-1:0] span_seen;
  logic                 bank_q;
  entry_t               entry_q;  // descriptor of the running dwell

  // The profile bit is formed when its set is written, so the start decision
  // only selects it. A head that fails the check is refused on the beat it
  // would have started on, and leaves the queue like a late one.
  assign profile_ok  = cfg.next_profile_ok[head_entry.desc.profile];
  assign start_ready = ~active_q & (head_q != tail_q) & profile_ok;
  assign start_match = snap.valid & ~active_q & (head_q != tail_q)
                     & (head_entry.desc.start_time == snap.time_stamp);
  assign start_now   = start_match & profile_ok;
  assign refuse_now  = start_match & ~profile_ok;
  assign take_now = start_now | (snap.valid & active_q & (phase_q == '0));
  assign last_now = snap.valid & active_q & (phase_q == '0) & (takes_left_q == LEN_W'(1));

  // LATE CHECK
  // Three stages: the earliest stamp a queued dwell can still start on, the
  // comparison of every entry, and the removal of the leading late run.
  logic [TIME_W-1:0] earliest_q;
  logic [ DEPTH-1:0] late_q;
  logic [ DEPTH-1:0] checked_q;  // entry was live when compared
  logic [ DEPTH-1:0] removable;
  logic [ DEPTH-1:0] run;
  logic [ PTR_W-1:0] remove_count;
  logic [ DEPTH-1:0] removed;
  logic              late_event_q;
  logic [ PTR_W-1:0] late_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      earliest_q <= '0;
      late_q     <= '0;
      checked_q  <= '0;
    end else begin
      earliest_q <= snap.next_time + TIME_W'(span_seen);
      for (int i = 0; i < DEPTH; i++) begin
        late_q[i] <= queue_q[i].desc.start_time < earliest_q;
      end
      checked_q <= live;
    end
  end

  always_comb begin
    removable = late_q & checked_q & live;
    for (int j = 0; j < DEPTH; j++) begin
      run[j] = removable[IDX_W'(head_idx+IDX_W'(j))];
      if (j > 0) begin
        run[j] = run[j] & run[j-1];
      end
    end
    remove_count = '0;
    for (int j = 0; j < DEPTH; j++) begin
      remove_count = remove_count + PTR_W'(run[j]);
    end
    removed = span_mask(head_idx, remove_count);
  end

  // LATE RECORDS
  logic              drain_live;
  logic              drain_emit;
  logic              drain_skip;
  logic              late_valid_q;
  logic              late_profile_q;  // the record is a profile record
  logic [FLAG_W-1:0] late_flag;
  ctx_t              late_ctx;
  logic [ SEQ_W-1:0] late_seq_q;
  logic [  ID_W-1:0] late_id_q;
  logic [ LEN_W-1:0] late_snapshots_q;
  logic [TIME_W-1:0] late_start_q;

  assign drain_live = drain_q != head_q;
  assign drain_emit = drain_live & late_mark_q[drain_idx] & (~late_valid_q | late.ready);
  assign drain_skip = drain_live & ~late_mark_q[drain_idx];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_valid_q <= 1'b0;
    end else if (drain_emit) begin
      late_valid_q <= 1'b1;
    end else if (late.ready) begin
      late_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_emit) begin
      late_seq_q       <= queue_q[drain_idx].seq;
      late_id_q        <= queue_q[drain_idx].desc.dwell_id;
      late_snapshots_q <= queue_q[drain_idx].desc.snapshots;
      late_start_q     <= queue_q[drain_idx].desc.start_time;
      late_profile_q   <= profile_mark_q[drain_idx];
    end
  end

  always_comb begin
    late_ctx                 = '0;
    late_ctx.seq             = late_seq_q;
    late_ctx.desc.dwell_id   = late_id_q;
    late_ctx.desc.snapshots  = late_snapshots_q;
    late_ctx.desc.start_time = late_start_q;
  end

  assign late_flag = FLAG_W'(1) << (late_profile_q ? FLAG_PROFILE : FLAG_LATE);

  // POINTERS
  // A refused entry is marked for a record like a late one, and its profile
  // mark selects the kind of that record. The head moves on a start and on a
  // refusal alike, so its update does not wait for the profile bit.
  logic profile_event_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q         <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      late_mark_q     <= '0;
      profile_mark_q  <= '0;
      late_event_q    <= 1'b0;
      late_count_q    <= '0;
      profile_event_q <= 1'b0;
    end else begin
      drain_q         <= drain_q + PTR_W'(drain_emit | drain_skip);
      head_q          <= head_q + remove_count + PTR_W'(start_match);
      tail_q          <= tail_q + PTR_W'(push_accept);
      late_event_q    <= remove_count != '0;
      late_count_q    <= remove_count;
      profile_event_q <= refuse_now;
      for (int i = 0; i < DEPTH; i++) begin
        if (push_accept && tail_q[IDX_W-1:0] == IDX_W'(i)) begin
          late_mark_q[i]    <= 1'b0;
          profile_mark_q[i] <= 1'b0;
        end else if (removed[i]) begin
          late_mark_q[i] <= 1'b1;
        end else if (refuse_now && head_idx == IDX_W'(i)) begin
          late_mark_q[i]    <= 1'b1;
          profile_mark_q[i] <= 1'b1;
        end
      end
    end
  end

  // DWELL SEQUENCING
  always_ff @(posedge clk_i) begin
    if (start_now) begin
      entry_q <= head_entry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      takes_left_q <= '0;
      phase_q      <= '0;
      bank_q       <= 1'b1;
    end else if (start_now) begin
      active_q     <= 1'b1;
      takes_left_q <= head_entry.desc.snapshots - 1'b1;
      phase_q      <= head_entry.desc.decim - 1'b1;
      bank_q       <= ~bank_q;
    end else if (snap.valid && active_q) begin
      if (phase_q == '0) begin
        takes_left_q <= takes_left_q - 1'b1;
        phase_q      <= entry_q.desc.decim - 1'b1;
        if (takes_left_q == LEN_W'(1)) begin
          active_q <= 1'b0;
        end
      end else begin
        phase_q <= phase_q - 1'b1;
      end
    end
  end

  // SPAN OF THE RUNNING DWELL
  // (L - 1) * D is formed in the two clocks after the start, before the next
  // beat can arrive. Until then the late check sees span 0, which is safe.
  logic              span_load_q;
  logic              span_add_q;
  logic [PART_W-1:0] span_low_q;
  logic [PART_W-1:0] span_high_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      span_load_q <= 1'b0;
      span_add_q  <= 1'b0;
    end else begin
      span_load_q <= start_now;
      span_add_q  <= span_load_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_load_q) begin
      span_low_q  <= PART_W'(takes_left_q[SPLIT-1:0]) * PART_W'(entry_q.desc.decim);
      span_high_q <= PART_W'(takes_left_q[COUNT_W-1:SPLIT]) * PART_W'(entry_q.desc.decim);
    end
  end

  logic [SPAN_W-1:0] span_d;

  always_comb begin
    span_d = span_q;
    if (span_add_q) begin
      span_d = (SPAN_W'(span_high_q) << SPLIT) + SPAN_W'(span_low_q);
    end else if (snap.valid && active_q) begin
      span_d = span_less_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      span_q      <= '0;
      span_less_q <= '1;
    end else begin
      span_q      <= span_d;
      span_less_q <= span_d - 1'b1;
    end
  end

  // snap.next_time steps in the clock a beat is presented, one clock before
  // span_q counts that beat, so the late check uses the counted value.
  assign span_seen = (snap.valid && active_q) ? span_less_q : span_q;

  // DWELL FLAGS
  logic [FLAG_W-1:0] beat_flags;
  logic [FLAG_W-1:0] flags_q;
  logic [DEAD_W-1:0] dead_floor;
  logic [     N-1:0] quiet;
  logic [     N-1:0] dead_q;

  always_comb begin
    beat_flags                 = '0;
    beat_flags[FLAG_GAP]       = snap.valid & snap.gap;
    beat_flags[FLAG_OVERRANGE] = snap.valid & snap.overrange;
    beat_flags[FLAG_TIME_LOAD] = snap.time_load;
    beat_flags[FLAG_RATE]      = snap.rate_drop;
  end

  // The set applied at the start stays in cfg.active_set until the next start.
  assign dead_floor = active_q ? cfg.active_set.thresh.dead_floor : cfg.next_set.thresh.dead_floor;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      quiet[n] = magnitude(sample_t'(snap.re[n])) <= MAG_W'(dead_floor) &&
        magnitude(sample_t'(snap.im[n])) <= MAG_W'(dead_floor);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flags_q <= '0;
      dead_q  <= '0;
    end else begin
      if (start_now) begin
        flags_q <= beat_flags;
        dead_q  <= quiet;
      end else if (active_q) begin
        flags_q <= flags_q | beat_flags;
        if (take_now) begin
          dead_q <= dead_q & quiet;
        end
      end
    end
  end

  // CLOSING
  // Everything but the saturation of calibration and coupling is known at
  // the last take. The context is parked here until that take leaves the
  // coupling correction. The next dwell can start on the following beat, but
  // its own last take is at least MIN_SNAPSHOTS beats later, long after this
  // context has been read.
  ctx_t closing_ctx;
  ctx_t closing_q;

  always_comb begin
    closing_ctx                  = '0;
    closing_ctx.seq              = entry_q.seq;
    closing_ctx.desc             = entry_q.desc;
    closing_ctx.grid             = cfg.active_set.grid[entry_q.desc.profile];
    closing_ctx.thresh           = cfg.active_set.thresh;
    closing_ctx.alpha            = cfg.active_set.alpha;
    closing_ctx.flags            = flags_q | beat_flags;
    closing_ctx.flags[FLAG_DEAD] = |(dead_q & quiet);
    closing_ctx.end_time         = snap.time_stamp;
    closing_ctx.end_cycle        = cfg.cycle - 32'(INGEST_LATENCY);
  end

  always_ff @(posedge clk_i) begin
    if (last_now) begin
      closing_q <= closing_ctx;
    end
  end

  // CALIBRATION AND COUPLING
  // Ingest calibrates every presented beat and the coupling correction
  // follows. The head's start time and whether it can start are announced to
  // ingest, and it switches to the set in cfg.next_set on the presented beat
  // whose stamp matches, which is the beat of start_now. The marks of each
  // beat wait here for its coupled samples.
  mark_t                      beat_mark;
  mark_t [MARK_DELAY-1:0]     mark_q;
  logic                       cal_valid;
  mark_t                      cal_mark;
  logic [N-1:0][SAMPLE_W-1:0] cal_re;
  logic [N-1:0][SAMPLE_W-1:0] cal_im;
  logic                       cal_saturated;

  always_comb begin
    beat_mark.take = take_now;
    beat_mark.first = start_now;
    beat_mark.last = last_now;
    beat_mark.bank = start_now ? ~bank_q : bank_q;
    beat_mark.in_dwell = start_now | active_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= {mark_q[MARK_DELAY-2:0], beat_mark};
    end
  end

  assign cal.start_ready = start_ready;
  assign cal.start_time  = head_entry.desc.start_time;
  assign cal_valid       = cal.valid;
  assign cal_mark        = mark_q[MARK_DELAY-1];
  assign cal_re          = cal.re;
  assign cal_im          = cal.im;
  assign cal_saturated   = cal.saturated;

  // SATURATION OF THE DWELL
  logic saturated_q;  // a beat of the dwell saturated, not counting the present one

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      saturated_q <= 1'b0;
    end else if (cal_valid && cal_mark.in_dwell) begin
      saturated_q <= (saturated_q & ~cal_mark.first) | cal_saturated;
    end
  end

  // TAKE AND CLOSED OUTPUT
  logic                       take_valid_q;
  logic                       take_first_q;
  logic                       take_last_q;
  logic                       take_bank_q;
  logic [N-1:0][SAMPLE_W-1:0] take_re_q;
  logic [N-1:0][SAMPLE_W-1:0] take_im_q;
  logic                       closed_valid_q;
  ctx_t                       closed_ctx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      take_valid_q   <= 1'b0;
      take_first_q   <= 1'b0;
      take_last_q    <= 1'b0;
      take_bank_q    <= 1'b0;
      closed_valid_q <= 1'b0;
    end else begin
      take_valid_q   <= cal_valid & cal_mark.take;
      take_first_q   <= cal_valid & cal_mark.first;
      take_last_q    <= cal_valid & cal_mark.last;
      closed_valid_q <= cal_valid & cal_mark.last;
      if (cal_valid && cal_mark.take) begin
        take_bank_q <= cal_mark.bank;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cal_valid && cal_mark.take) begin
      take_re_q <= cal_re;
      take_im_q <= cal_im;
    end
  end

  ctx_t closed_ctx;

  always_comb begin
    closed_ctx = closing_q;
    closed_ctx.flags[FLAG_OVERRANGE] = closing_q.flags[FLAG_OVERRANGE] | saturated_q | cal_saturated;
  end

  always_ff @(posedge clk_i) begin
    if (cal_valid && cal_mark.last) begin
      closed_ctx_q <= closed_ctx;
    end
  end

  // OUTPUTS
  assign push.resp_valid    = resp_valid_q;
  assign push.resp          = resp_q;
  assign push.resp_seq      = resp_seq_q;
  assign push.level         = tail_q - drain_q;
  assign slot.alloc         = alloc_q;
  assign cfg.apply          = start_now;
  assign cfg.start_seq      = head_entry.seq;
  assign take.valid         = take_valid_q;
  assign take.re            = take_re_q;
  assign take.im            = take_im_q;
  assign take.first         = take_first_q;
  assign take.last          = take_last_q;
  assign take.bank          = take_bank_q;
  assign closed.valid       = closed_valid_q;
  assign closed.ctx         = closed_ctx_q;
  assign late.valid         = late_valid_q;
  assign late.kind          = late_profile_q ? CMPL_PROFILE : CMPL_LATE;
  assign late.record        = error_record(late_ctx, late_flag);
  assign stat.dwell_active  = active_q;
  assign stat.late_event    = late_event_q;
  assign stat.late_count    = late_count_q;
  assign stat.profile_event = profile_event_q;

endmodule
