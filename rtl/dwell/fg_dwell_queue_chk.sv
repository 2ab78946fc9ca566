// Scoreboard of every sequence number through the descriptor queue.
module fg_dwell_queue_chk
  import fg_pkg::*;
#(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned PTR_W = 5
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               snap_valid,
  input logic [ TIME_W-1:0] snap_stamp,
  input logic               snap_time_load,
  input logic               active,
  input logic [  LEN_W-1:0] takes_left,
  input logic [DECIM_W-1:0] phase,
  input logic [DECIM_W-1:0] decim,
  input logic               start_now,
  input logic               refuse_now,
  input logic               last_now,
  input logic [  SEQ_W-1:0] head_seq,
  input logic [ TIME_W-1:0] head_start,
  input logic [  PTR_W-1:0] drain_ptr,
  input logic [  PTR_W-1:0] head_ptr,
  input logic [  PTR_W-1:0] tail_ptr,
  input logic [  DEPTH-1:0] live_mask,
  input logic [  DEPTH-1:0] late_mark,
  input logic [  PTR_W-1:0] remove_count,
  input logic               push_accept,
  input logic [  SEQ_W-1:0] push_seq,
  input logic               slot_alloc,
  input logic [  SEQ_W-1:0] slot_next_seq,
  input logic               late_valid,
  input logic               late_ready,
  input logic [  SEQ_W-1:0] late_seq,
  input logic               closed_valid,
  input logic [  SEQ_W-1:0] closed_seq
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned ROWS = SLOTS;  // numbers in use at most, one per record slot
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = ROW_W + 1;

  logic [SEQ_W-1:0] next_seq;
  logic             late_taken;

  assign next_seq   = slot_next_seq + SEQ_W'(slot_alloc);
  assign late_taken = late_valid && late_ready;

`ifndef FORMAL
  // SCOREBOARD
  // One row per number in use, from its accepted push to its late record
  // or closed context. The proofs follow one arbitrary number instead, which
  // stands for all of them.
  logic [ROWS-1:0]            used_q;
  logic [ROWS-1:0]            started_q;
  logic [ROWS-1:0]            rejected_q;
  logic [ROWS-1:0][SEQ_W-1:0] row_seq_q;

  function automatic logic [ROWS-1:0] rows_of(input logic [ROWS-1:0] used,
                                              input logic [ROWS-1:0][SEQ_W-1:0] row_seq,
                                              input logic [SEQ_W-1:0] seq);
    logic [ROWS-1:0] hit;
    for (int r = 0; r < ROWS; r++) begin
      hit[r] = used[r] && row_seq[r] == seq;
    end
    return hit;
  endfunction

  logic [ROWS-1:0] push_rows;
  logic [ROWS-1:0] start_rows;
  logic [ROWS-1:0] reject_rows;
  logic [ROWS-1:0] late_rows;
  logic [ROWS-1:0] closed_rows;
  logic [ROWS-1:0] free_row;  // lowest unused row
  logic            rejects_waiting;  // every removed number was waiting in the queue

  always_comb begin
    logic [ROWS-1:0] hit;
    logic            found;
    push_rows = rows_of(used_q, row_seq_q, push_seq);
    start_rows = rows_of(used_q, row_seq_q, head_seq);
    late_rows = rows_of(used_q, row_seq_q, late_seq);
    closed_rows = rows_of(used_q, row_seq_q, closed_seq);

    hit = '0;
    reject_rows = refuse_now ? start_rows : '0;
    rejects_waiting = !refuse_now || (start_rows != '0
                                      && (start_rows & (started_q | rejected_q)) == '0);
    for (int j = 0; j < DEPTH; j++) begin
      if (PTR_W'(j) < remove_count) begin
        hit = rows_of(used_q, row_seq_q, head_seq + SEQ_W'(j));
        if (hit == '0 || (hit & (started_q | rejected_q)) != '0) begin
          rejects_waiting = 1'b0;
        end
        reject_rows = reject_rows | hit;
      end
    end

    free_row = '0;
    found    = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      if (!used_q[r] && !found) begin
        free_row[r] = 1'b1;
        found       = 1'b1;
      end
    end
  end

  logic [ROWS-1:0] done_rows;

  assign done_rows = (late_taken ? late_rows : '0) | (closed_valid ? closed_rows : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q     <= '0;
      started_q  <= '0;
      rejected_q <= '0;
    end else begin
      used_q     <= (used_q & ~done_rows) | (push_accept ? free_row : '0);
      started_q  <= (started_q | (start_now ? start_rows : '0)) & ~(push_accept ? free_row : '0);
      rejected_q <= (rejected_q | reject_rows) & ~(push_accept ? free_row : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS; r++) begin
      if (push_accept && free_row[r]) begin
        row_seq_q[r] <= push_seq;
      end
    end
  end

  // Numbers waiting in the live queue, and rejected ones waiting for their
  // late record
  logic [COUNT_W-1:0] queued_count;
  logic [COUNT_W-1:0] rejected_count;
  logic [COUNT_W-1:0] marked_count;
  logic               both_ways;

  always_comb begin
    queued_count   = '0;
    rejected_count = '0;
    both_ways      = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      queued_count   = queued_count + COUNT_W'(used_q[r] && !started_q[r] && !rejected_q[r]);
      rejected_count = rejected_count + COUNT_W'(used_q[r] && rejected_q[r]);
      both_ways      = both_ways | (used_q[r] && started_q[r] && rejected_q[r]);
    end
    marked_count = COUNT_W'(late_valid);
    for (int i = 0; i < DEPTH; i++) begin
      if ({1'b0, IDX_W'(IDX_W'(i) - drain_ptr[IDX_W-1:0])} < PTR_W'(tail_ptr - drain_ptr)
          && !live_mask[i] && late_mark[i]) begin
        marked_count = marked_count + 1'b1;
      end
    end
  end

  // EXACTLY ONCE
  a_accept_fresh :
  assert property (@(posedge clk_i) !rst_ni || !push_accept || push_rows == '0);

  a_rows_free :
  assert property (@(posedge clk_i) !rst_ni || !push_accept || free_row != '0);

  a_start_once :
  assert property (@(posedge clk_i)
    !rst_ni || !start_now || (start_rows != '0 && (start_rows & (started_q | rejected_q)) == '0));

  a_reject_once :
  assert property (@(posedge clk_i) !rst_ni || rejects_waiting);

  a_start_or_reject :
  assert property (@(posedge clk_i) !rst_ni || !start_now || (start_rows & reject_rows) == '0);

  a_one_way :
  assert property (@(posedge clk_i) !rst_ni || !both_ways);

  a_late_once :
  assert property (@(posedge clk_i) !rst_ni || !late_taken || (late_rows & rejected_q) != '0);

  a_close_once :
  assert property (@(posedge clk_i) !rst_ni || !closed_valid || (closed_rows & started_q) != '0);

  // WHERE A NUMBER WAITS
  a_queued :
  assert property (@(posedge clk_i)
    !rst_ni || queued_count == COUNT_W'(PTR_W'(tail_ptr - head_ptr)));

  a_late_waiting :
  assert property (@(posedge clk_i) !rst_ni || rejected_count == marked_count);

`endif

  // QUEUE ORDER
  a_head_next :
  assert property (@(posedge clk_i)
    !rst_ni || tail_ptr == head_ptr || head_seq == next_seq - SEQ_W'(PTR_W'(tail_ptr - head_ptr)));

  // LATE RECORD ORDER
  // Ages count accepted pushes since a number was reserved, saturating well
  // above the queue depth. Each late record must be younger than the last.
  localparam int unsigned AGE_W = 7;
  localparam logic [AGE_W-1:0] AGE_CAP = '1;

  logic [AGE_W-1:0] late_age_q;
  logic [SEQ_W-1:0] late_age_full;
  logic [AGE_W-1:0] late_age;

  assign late_age_full = next_seq - late_seq;
  assign late_age = late_age_full < SEQ_W'(AGE_CAP) ? AGE_W'(late_age_full) : AGE_CAP;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_age_q <= AGE_CAP;
    end else if (late_taken) begin
      late_age_q <= late_age + AGE_W'(push_accept && late_age != AGE_CAP);
    end else if (late_age_q != AGE_CAP && push_accept) begin
      late_age_q <= late_age_q + 1'b1;
    end
  end

  a_late_in_push_order :
  assert property (@(posedge clk_i) !rst_ni || !late_taken || late_age < late_age_q);

  // CLOSING ORDER
  logic [SEQ_W-1:0] run_seq_q;
  logic [SEQ_W-1:0] closing_seq_q;

  always_ff @(posedge clk_i) begin
    if (start_now) begin
      run_seq_q <= head_seq;
    end
    if (last_now) begin
      closing_seq_q <= run_seq_q;
    end
  end

  a_closed_last_started :
  assert property (@(posedge clk_i) !rst_ni || !closed_valid || closed_seq == closing_seq_q);

  // PROGRESS
  // An entry live two clocks ago has been through the late check, so it is
  // the head at a beat with no dwell running only if it can still start.
  logic [DEPTH-1:0] live_1_q;
  logic [DEPTH-1:0] live_2_q;
  logic             head_checked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_1_q <= '0;
      live_2_q <= '0;
    end else begin
      live_1_q <= live_mask;
      live_2_q <= live_1_q;
    end
  end

  assign head_checked = tail_ptr != head_ptr && live_2_q[head_ptr[IDX_W-1:0]];

  a_head_on_time :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid || active || !head_checked || head_start >= snap_stamp);

  // While a dwell runs, a checked head must start after its last take. The
  // late check sees the span from the third clock after the start, so the
  // rule holds from the sixth clock on.
  localparam int unsigned LEFT_W = LEN_W + DECIM_W;
  localparam int unsigned SPAN_SEEN = 6;

  logic [       2:0] since_start_q;  // clocks since the last start, saturating
  logic [LEFT_W-1:0] beats_left;  // this beat and the later ones up to the last take

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_start_q <= 3'(SPAN_SEEN);
    end else if (start_now) begin
      since_start_q <= 3'd1;
    end else if (since_start_q != 3'(SPAN_SEEN)) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  assign beats_left = LEFT_W'(takes_left - 1'b1) * LEFT_W'(decim) + LEFT_W'(phase) + 1'b1;

  a_head_after_running :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid || !active || !head_checked || since_start_q != 3'(SPAN_SEEN)
    || head_start >= snap_stamp + TIME_W'(beats_left));

  // Without a time load the stamps of two beats differ by one, so a head
  // waits at most its start time minus the stamp of the first beat it saw.
  logic              wait_valid_q;
  logic [ SEQ_W-1:0] wait_seq_q;
  logic [TIME_W-1:0] wait_first_q;
  logic [TIME_W-1:0] wait_beats_q;  // beats since the first one
  logic              wait_same;

  assign wait_same = wait_valid_q && head_checked && head_seq == wait_seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || snap_time_load) begin
      wait_valid_q <= 1'b0;
    end else if (snap_valid) begin
      wait_valid_q <= head_checked;
      wait_seq_q   <= head_seq;
      if (wait_same) begin
        wait_beats_q <= wait_beats_q + 1'b1;
      end else begin
        wait_first_q <= snap_stamp;
        wait_beats_q <= '0;
      end
    end
  end

  a_head_wait :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid || snap_time_load || !wait_same
    || wait_beats_q + 1'b1 <= head_start - wait_first_q);

endmodule

bind fg_dwell fg_dwell_queue_chk #(
  .DEPTH(DEPTH),
  .PTR_W(PTR_W)
) u_dwell_queue_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .snap_valid    (snap.valid),
  .snap_stamp    (snap.time_stamp),
  .snap_time_load(snap.time_load),
  .active        (active_q),
  .takes_left    (takes_left_q),
  .phase         (phase_q),
  .decim         (entry_q.desc.decim),
  .start_now     (start_now),
  .refuse_now    (refuse_now),
  .last_now      (last_now),
  .head_seq      (head_entry.seq),
  .head_start    (head_entry.desc.start_time),
  .drain_ptr     (drain_q),
  .head_ptr      (head_q),
  .tail_ptr      (tail_q),
  .live_mask     (live),
  .late_mark     (late_mark_q),
  .remove_count  (remove_count),
  .push_accept   (push_accept),
  .push_seq      (push_seq),
  .slot_alloc    (slot.alloc),
  .slot_next_seq (slot.next_seq),
  .late_valid    (late.valid),
  .late_ready    (late.ready),
  .late_seq      (late.record.seq),
  .closed_valid  (closed.valid),
  .closed_seq    (closed.ctx.seq)
);
