// Assertions on the record buffer's intake and in-order commit.
module fg_dma_records_chk
  import fg_pkg::*;
#(
    parameter int unsigned              N            = 16,
    parameter int unsigned              M_MAX        = 6,
    parameter int unsigned              BULK_SOURCES = 1,
    parameter logic        [FLAG_W-1:0] NOTE_FLAGS   = FLAG_W'(1) << FLAG_DUMP_CUT,
    parameter int unsigned              COUNT_SOURCE = 0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        alloc,
    input logic                        result_valid,
    input logic       [     SEQ_W-1:0] result_seq,
    input logic       [      ID_W-1:0] result_dwell_id,
    input logic       [    FLAG_W-1:0] result_flags,
    input logic       [     SEQ_W-1:0] result_seed_seq,
    input logic       [           2:0] wait_valid,  // late, overrun_a, overrun_b
    input logic       [           2:0] wait_ready,
    input record_t    [           2:0] wait_record,
    input cmpl_kind_e [           2:0] wait_kind,
    input cmpl_kind_e                  result_kind,
    input logic                        held_lock,
    input logic       [           2:0] held_port,
    input logic                        stage_busy,
    input logic       [           3:0] stage_beat,
    input logic       [     SEQ_W-1:0] stage_seq,
    input logic                        cmpl_take,
    input logic       [     SEQ_W-1:0] cmpl_seq,
    input logic       [     SLOTS-1:0] complete,
    input logic                        commit_now,
    input logic                        commit_bypass,
    input logic       [     SEQ_W-1:0] alloc_ptr,
    input logic       [     SEQ_W-1:0] commit_ptr,
    input logic                        retire,
    input logic                        res_strobe,
    input logic       [      ID_W-1:0] res_dwell_id,
    input logic                        res_error,
    input logic                        latency_valid,
    // record port
    input logic       [     SEQ_W-1:0] written_seq,
    input logic       [      ID_W-1:0] head_id,
    input logic                        record_read,
    input logic       [           3:0] record_read_beat,
    input logic       [    SLOT_W-1:0] record_read_slot,
    input logic       [AXI_DATA_W-1:0] record_read_data,
    input logic                        ram_wr_en,
    input logic       [    SLOT_W-1:0] ram_wr_slot,
    // bulk source notes
    input logic       [BULK_SOURCES-1:0]                   note_valid,
    input logic       [BULK_SOURCES-1:0][       SEQ_W-1:0] note_seq,
    input logic       [BULK_SOURCES-1:0][      FLAG_W-1:0] note_flags,
    input logic       [BULK_SOURCES-1:0][DUMP_BEATS_W-1:0] note_count
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  // Shadow of the record buffer: counts of the reservations, commits and
  // retires, and the completion of each slot until it retires
  logic [ SEQ_W-1:0] alloc_count_q;
  logic [ SEQ_W-1:0] commit_count_q;
  logic [ SEQ_W-1:0] retire_count_q;
  logic [ SLOTS-1:0] committed_q;
  logic [ SLOTS-1:0] done_q;
  logic [SLOT_W-1:0] result_slot;
  logic [SLOT_W-1:0] cmpl_slot;
  logic [SLOT_W-1:0] commit_slot;
  logic [SLOT_W-1:0] strobe_slot;
  logic [SLOT_W-1:0] head_slot;

  assign result_slot = result_seq[SLOT_W-1:0];
  assign cmpl_slot   = cmpl_seq[SLOT_W-1:0];
  assign commit_slot = commit_ptr[SLOT_W-1:0];
  assign strobe_slot = SLOT_W'(commit_count_q - 1'b1);
  assign head_slot   = retire_count_q[SLOT_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_count_q  <= '0;
      commit_count_q <= '0;
      retire_count_q <= '0;
      committed_q    <= '0;
      done_q         <= '0;
    end else begin
      alloc_count_q  <= alloc_count_q + SEQ_W'(alloc);
      commit_count_q <= commit_count_q + SEQ_W'(commit_now);
      retire_count_q <= retire_count_q + SEQ_W'(retire);
      if (retire) begin
        committed_q[head_slot] <= 1'b0;
        done_q[head_slot]      <= 1'b0;
      end
      if (commit_now) begin
        committed_q[commit_slot] <= 1'b1;
      end
      if (cmpl_take) begin
        done_q[cmpl_slot] <= 1'b1;
      end
    end
  end

  // Kind and dwell ID of each slot, from the port that completed it
  logic [SLOTS-1:0] port_error_q;
  logic [SLOTS-1:0][ID_W-1:0] port_id_q;

  always_ff @(posedge clk_i) begin
    if (result_valid) begin
      port_error_q[result_slot] <= (result_kind != CMPL_RESULT);
      port_id_q[result_slot]    <= result_dwell_id;
    end
    for (int port = 0; port < 3; port++) begin
      if (wait_valid[port] && wait_ready[port]) begin
        port_error_q[wait_record[port].seq[SLOT_W-1:0]] <= (wait_kind[port] != CMPL_RESULT);
        port_id_q[wait_record[port].seq[SLOT_W-1:0]]    <= wait_record[port].dwell_id;
      end
    end
  end

  // RESERVATION AND COMPLETION
  a_pointer_counts :
  assert property (@(posedge clk_i) disable iff (off)
    alloc_ptr == alloc_count_q && commit_ptr == commit_count_q)
  else $error("alloc or commit pointer differs from the count of its events");

  assert property (@(posedge clk_i) disable iff (off)
    cmpl_take |-> (cmpl_seq - commit_ptr) < (alloc_ptr - commit_ptr)
               && !complete[cmpl_seq[SLOT_W-1:0]])
  else $error("completion of a slot that is not reserved or already complete");

  // COMMIT
  assert property (@(posedge clk_i) disable iff (off) commit_now |-> !committed_q[commit_slot])
  else $error("slot committed twice");

  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> commit_now && commit_bypass)
  else $error("result did not commit in the clock it completed");

  a_commit_completed :
  assert property (@(posedge clk_i) disable iff (off)
    commit_now |-> done_q[commit_slot] || (cmpl_take && cmpl_slot == commit_slot))
  else $error("slot committed before it completed");

  a_commit_strobe :
  assert property (@(posedge clk_i) disable iff (off)
    res_strobe |-> res_dwell_id == port_id_q[strobe_slot] && $past(
      commit_now
  ))
  else $error("result strobe does not carry the dwell ID of the committed record");

  a_strobe_error :
  assert property (@(posedge clk_i) disable iff (off)
    res_strobe |-> res_error == port_error_q[strobe_slot])
  else $error("error qualifier differs from the kind of the committed record");

  a_commit_any_order :
  assert property (@(posedge clk_i) disable iff (off)
    commit_ptr != alloc_ptr && done_q[commit_slot] |-> commit_now)
  else $error("the oldest completed slot did not commit");

  a_retire_committed :
  assert property (@(posedge clk_i) disable iff (off)
    retire |-> retire_count_q != commit_ptr && committed_q[head_slot])
  else $error("slot retired before it committed");

  a_latency_strobe :
  assert property (@(posedge clk_i) disable iff (off)
    latency_valid == $past(res_strobe && !res_error))
  else $error("latency not reported exactly one clock after the strobe of a result");

  // RECORD PORT
  // Only the staged result can be committed and not yet written, so the
  // written pointer is the commit pointer or that result's number.
  a_written :
  assert property (@(posedge clk_i) disable iff (off)
    (stage_busy ? (stage_seq - written_seq) < (alloc_ptr - written_seq) : written_seq == commit_ptr)
    && (commit_ptr - written_seq) <= (commit_ptr - retire_count_q))
  else $error("written pointer passes a staged result or lags the commit pointer");

  a_head_id :
  assert property (@(posedge clk_i) disable iff (off) retire |-> head_id == port_id_q[head_slot])
  else $error("dwell ID of the retiring record differs from the one that completed it");

  a_read_written :
  assert property (@(posedge clk_i) disable iff (off)
    record_read && ram_wr_en |-> record_read_slot != ram_wr_slot)
  else $error("record beat read from a slot being written");

  // BULK NOTES
  // Shadow of every reserved slot's note and of the flags its completion
  // wrote, to check beat 0 as the writer reads it out
  localparam int unsigned FLAGS_LSB = 48;
  localparam int unsigned DUMP_BEATS_LSB = 112;

  logic [SLOTS-1:0][FLAG_W-1:0] shadow_flags_q;
  logic [SLOTS-1:0][DUMP_BEATS_W-1:0] shadow_count_q;
  logic [SLOTS-1:0][FLAG_W-1:0] written_flags_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [FLAG_W-1:0] flags;
      logic [DUMP_BEATS_W-1:0] count;
      flags = shadow_flags_q[slot];
      count = shadow_count_q[slot];
      if (alloc && alloc_ptr[SLOT_W-1:0] == SLOT_W'(slot)) begin
        flags = '0;
        count = '0;
      end
      for (int source = 0; source < BULK_SOURCES; source++) begin
        if (note_valid[source] && note_seq[source][SLOT_W-1:0] == SLOT_W'(slot)) begin
          flags |= note_flags[source];
          if (source == COUNT_SOURCE) begin
            count = note_count[source];
          end
        end
      end
      shadow_flags_q[slot] <= flags;
      shadow_count_q[slot] <= count;
    end
    if (result_valid) begin
      written_flags_q[result_slot] <= result_flags;
    end
    for (int port = 0; port < 3; port++) begin
      if (wait_valid[port] && wait_ready[port]) begin
        written_flags_q[wait_record[port].seq[SLOT_W-1:0]] <= wait_record[port].flags;
      end
    end
  end

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_note
    a_note_flags :
    assert property (@(posedge clk_i) disable iff (off)
      note_valid[source] |-> (note_flags[source] & ~NOTE_FLAGS) == '0)
    else $error("bulk note sets a flag that the buffer does not keep");
  end

  // Beat 0 carries the record's own flags and its notes' flags, and a result
  // also the count. Other records have a count of zero.
  logic head_read_q;
  logic [FLAG_W-1:0] head_flags_q;
  logic [DUMP_BEATS_W-1:0] head_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_read_q <= 1'b0;
    end else begin
      head_read_q <= record_read && record_read_beat == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    head_flags_q <= written_flags_q[record_read_slot] | shadow_flags_q[record_read_slot];
    head_count_q <= port_error_q[record_read_slot] ? '0 : shadow_count_q[record_read_slot];
  end

  a_note_merged :
  assert property (@(posedge clk_i) disable iff (off)
    head_read_q |-> record_read_data[FLAGS_LSB+:FLAG_W] == head_flags_q
                 && record_read_data[DUMP_BEATS_LSB+:DUMP_BEATS_W] == head_count_q)
  else $error("beat 0 of a record does not carry its flags and its notes");

  // SEED BEAT
  // The last beat holds only the seed number, which results of track dwells
  // alone carry.
  localparam int unsigned SEED_BEAT = BEATS - 1;

  logic [SLOTS-1:0][SEQ_W-1:0] seed_q;
  logic seed_read_q;
  logic [SEQ_W-1:0] seed_expected_q;

  always_ff @(posedge clk_i) begin
    if (result_valid) begin
      seed_q[result_slot] <= result_seed_seq;
    end
    for (int port = 0; port < 3; port++) begin
      if (wait_valid[port] && wait_ready[port]) begin
        seed_q[wait_record[port].seq[SLOT_W-1:0]] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_read_q <= 1'b0;
    end else begin
      seed_read_q <= record_read && record_read_beat == 4'(SEED_BEAT);
    end
  end

  always_ff @(posedge clk_i) begin
    seed_expected_q <= seed_q[record_read_slot];
  end

  a_seed_beat :
  assert property (@(posedge clk_i) disable iff (off)
    seed_read_q |-> record_read_data == AXI_DATA_W'(seed_expected_q))
  else $error("last beat of a record does not carry its seed number alone");

  a_seed_of_track :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> (result_flags[FLAG_TRACK] || result_seed_seq == '0)
                  && (!result_flags[FLAG_SEEDS_EMPTY] || result_flags[FLAG_TRACK]))
  else $error("seed number or seeds-empty flag on a result of a search dwell");

  for (genvar port = 0; port < 3; port++) begin : g_untracked
    a_error_untracked :
    assert property (@(posedge clk_i) disable iff (off)
      wait_valid[port] |-> !wait_record[port].flags[FLAG_TRACK]
                        && !wait_record[port].flags[FLAG_SEEDS_EMPTY])
    else $error("late, overrun or profile record with the track or seeds-empty flag");
  end

  // Late, profile and stage A overrun records never take a note: no source
  // notes a dwell that did not reach its coarse pass or its stage A take.
  logic [SLOTS-1:0] noted_q;  // a note since the reservation
  logic [SLOTS-1:0] unnoted_q;  // completed on the late or overrun_a port
  logic [SLOTS-1:0] noted_now;

  always_comb begin
    noted_now = noted_q;
    for (int source = 0; source < BULK_SOURCES; source++) begin
      if (note_valid[source]) begin
        noted_now[note_seq[source][SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      noted_q   <= '0;
      unnoted_q <= '0;
    end else begin
      noted_q <= noted_now;
      for (int port = 0; port < 2; port++) begin
        if (wait_valid[port] && wait_ready[port]) begin
          unnoted_q[wait_record[port].seq[SLOT_W-1:0]] <= 1'b1;
        end
      end
      if (alloc) begin
        noted_q[alloc_ptr[SLOT_W-1:0]]   <= 1'b0;
        unnoted_q[alloc_ptr[SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_unnoted
    a_no_note_taken :
    assert property (@(posedge clk_i) disable iff (off)
      wait_valid[port] && wait_ready[port] |-> !noted_now[wait_record[port].seq[SLOT_W-1:0]])
    else $error("late, profile or stage A overrun record of a noted slot");
  end

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_unnoted_note
    a_no_note_after :
    assert property (@(posedge clk_i) disable iff (off)
      note_valid[source] |-> !unnoted_q[note_seq[source][SLOT_W-1:0]])
    else $error("note for a late, profile or stage A overrun record");
  end

  // COMPLETION INTAKE
  a_result_spacing :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> !stage_busy || stage_beat == 4'(BEATS - 1))
  else $error("result while the previous one is still being written");

  a_result_kind :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> result_kind == CMPL_RESULT)
  else $error("result port carries another completion kind");

  a_late_kind :
  assert property (@(posedge clk_i) disable iff (off)
    wait_valid[0] |-> wait_kind[0] == CMPL_LATE || wait_kind[0] == CMPL_PROFILE)
  else $error("late port carries a result or an overrun");

  a_overrun_kind :
  assert property (@(posedge clk_i) disable iff (off)
    wait_valid[1] || wait_valid[2] |-> (!wait_valid[1] || wait_kind[1] == CMPL_OVERRUN)
                                   && (!wait_valid[2] || wait_kind[2] == CMPL_OVERRUN))
  else $error("overrun port carries another completion kind");

  // Looking one clock back keeps a completion offered in the first clock
  // after a reset under the check.
  for (genvar port = 0; port < 3; port++) begin : g_held
    a_held_stable :
    assert property (@(posedge clk_i) disable iff (off)
      $past(wait_valid[port] && !wait_ready[port]) |-> wait_valid[port] && $stable(
        wait_record[port]
    ))
    else $error("held completion dropped or changed before it was taken");
  end

  a_held_lock :
  assert property (@(posedge clk_i) disable iff (off) held_lock |-> $onehot(
      held_port
  ) && (held_port & wait_valid) != '0)
  else $error("partly written completion left its port");

  c_held_paused :
  cover property (@(posedge clk_i) disable iff (off) held_lock && result_valid);

  c_commit_waiting :
  cover property (@(posedge clk_i) disable iff (off) commit_now && !commit_bypass && $past(
      commit_now && commit_bypass
  ));

endmodule

bind fg_dma_records fg_dma_records_chk #(
    .N           (N),
    .M_MAX       (M_MAX),
    .BULK_SOURCES(BULK_SOURCES),
    .NOTE_FLAGS  (NOTE_FLAGS),
    .COUNT_SOURCE(COUNT_SOURCE)
) u_fg_dma_records_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc          (slot.alloc),
    .result_valid   (result.valid),
    .result_seq     (result.record.seq),
    .result_dwell_id(result.record.dwell_id),
    .result_flags   (result.record.flags),
    .result_seed_seq(result.record.seed_seq),
    .wait_valid     (wait_valid),
    .wait_ready     ({overrun_b.ready, overrun_a.ready, late.ready}),
    .wait_record    ({overrun_b.record, overrun_a.record, late.record}),
    .wait_kind      ({overrun_b.kind, overrun_a.kind, late.kind}),
    .result_kind    (result.kind),
    .held_lock      (held_lock_q),
    .held_port      (held_port_q),
    .stage_busy     (stage_busy_q),
    .stage_beat     (4'(stage_beat_q)),
    .stage_seq      (stage_seq_q),
    .cmpl_take      (cmpl_take),
    .cmpl_seq       (cmpl_seq),
    .complete       (complete_q),
    .commit_now     (commit_now),
    .commit_bypass  (commit_bypass),
    .alloc_ptr      (alloc_ptr_q),
    .commit_ptr     (commit_ptr_q),
    .retire         (ring.retire),
    .res_strobe     (res_strobe_o),
    .res_dwell_id   (commit_id_q),
    .res_error      (commit_error_q),
    .latency_valid  (latency_valid_q),
    .written_seq    (ring.written_seq),
    .head_id        (ring.head_id),
    .record_read    (ring.read),
    .record_read_beat(4'(ring.read_beat)),
    .record_read_slot(ring.read_slot),
    .record_read_data(ring.read_data),
    .ram_wr_en      (ram_wr_en),
    .ram_wr_slot    (ram_wr_addr[SLOT_W-1:0]),
    .note_valid     (note_valid),
    .note_seq       (note_seq),
    .note_flags     (note_flags),
    .note_count     (note_count)
);
