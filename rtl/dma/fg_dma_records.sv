// Record buffer of the record writer: slot reservation, intake and in-order commit.
module fg_dma_records
  import fg_pkg::*;
#(
    parameter int unsigned              N            = 16,
    parameter int unsigned              M_MAX        = 6,
    parameter int unsigned              BULK_SOURCES = 1,
    parameter logic        [FLAG_W-1:0] NOTE_FLAGS   = FLAG_W'(1) << FLAG_DUMP_CUT,  // kept flags
    parameter int unsigned              COUNT_SOURCE = 0  // source of the dump-beats count
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
           fg_slot_if.dst            slot,
           fg_cmpl_if.dst            result,
           fg_cmpl_if.dst            late,
           fg_cmpl_if.dst            overrun_a,
           fg_cmpl_if.dst            overrun_b,
           fg_record_if.buffer       ring,
           fg_bulk_if.buffer         bulk           [BULK_SOURCES],
    input  logic          [    31:0] cycle_i,
    // commit strobe and status
    output logic                     res_strobe_o,
    output logic          [ID_W-1:0] res_dwell_id_o,
    output logic                     res_error_o,
    output logic                     commit_o,
    output logic          [    31:0] latency_o,
    output logic                     latency_valid_o,
    output logic                     overrun_event_o
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned BEAT_ADDR_W = $clog2(BEATS);  // beat within a record
  localparam int unsigned SOURCE_BEAT = 2;
  localparam int unsigned EIG_BEAT = SOURCE_BEAT + (M_MAX + 1) / 2;
  localparam int unsigned POL_BEAT = EIG_BEAT + (N + 3) / 4;
  localparam int unsigned SEED_BEAT = BEATS - 1;
  localparam int unsigned SOURCE_BITS = 64;
  localparam int unsigned EIG_BITS = 32;
  localparam int unsigned WAIT_PORTS = 3;  // late, overrun_a, overrun_b
  localparam int unsigned PORT_W = $clog2(WAIT_PORTS);

  typedef logic [BEATS-1:0][AXI_DATA_W-1:0] beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Record layout in ring beats, little-endian, unused bits zero. The end
  // cycle only feeds the latency register and is not written out.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AXI_DATA_W-1:0] format_head(input record_t record);
    logic [AXI_DATA_W-1:0] head;
    head = '0;
    head[31:0] = record.seq;
    head[47:32] = record.dwell_id;
    head[63:48] = record.flags;
    head[67:64] = record.sources;
    head[71:68] = record.dim;
    head[77:72] = record.exponent;
    head[96:80] = record.snapshots;
    head[127:112] = record.dump_beats;
    return head;
  endfunction

  function automatic beats_t format_record(input record_t record);
    beats_t beats;
    beats = '0;
    beats[0] = format_head(record);
    beats[1][63:0] = record.start_time;
    beats[1][127:64] = record.end_time;
    for (int j = 0; j < M_MAX; j++) begin
      beats[SOURCE_BEAT+j/2][SOURCE_BITS*(j%2)+:SOURCE_BITS] = {
        record.depth[j], record.el[j], record.az[j]
      };
    end
    for (int k = 0; k < N; k++) begin
      beats[EIG_BEAT+k/4][EIG_BITS*(k%4)+:EIG_BITS] = record.eig[k];
    end
    for (int j = 0; j < M_MAX; j++) begin
      beats[POL_BEAT+j/2][POL_W*(j%2)+:POL_W] = record.pol[j];
    end
    beats[SEED_BEAT][SEQ_W-1:0] = record.seed_seq;
    return beats;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SEQUENCE POINTERS
  // alloc >= commit >= the writer's issue >= its head, at most SLOTS apart
  logic [SEQ_W-1:0] alloc_ptr_q;
  logic [SEQ_W-1:0] commit_ptr_q;
  logic [SLOT_W:0] free_count_q;

  logic commit_now;

  // SLOT RESERVATION
  logic retire;

  assign retire = ring.retire;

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

  assign slot.next_seq = alloc_ptr_q;
  assign slot.free = (free_count_q != '0);
  assign slot.free_count = free_count_q;

  // COMPLETION INTAKE
  // A result is always taken. It is formatted into a staging register and
  // written one beat a clock over the next BEATS clocks. A held port is
  // written one beat a clock straight from its own record, which its source
  // holds until ready, and is taken in the clock of its last beat. The staged
  // result owns the memory port, so a held port waits while a result arrives
  // or is being written.
  logic [WAIT_PORTS-1:0] wait_valid;
  logic [WAIT_PORTS-1:0] wait_grant;  // port chosen when none is locked
  logic [PORT_W-1:0] rr_next_q;
  logic held_lock_q;  // a held record is partly written
  logic [WAIT_PORTS-1:0] held_port_q;  // one-hot, the locked port
  logic [WAIT_PORTS-1:0] held_select;
  logic [BEAT_ADDR_W-1:0] held_beat_q;
  logic held_write;
  logic held_last;
  logic held_take;
  record_t held_record;
  record_t held_output;
  slot_t held_slot;
  beats_t held_beats;

  logic stage_busy_q;
  logic [BEAT_ADDR_W-1:0] stage_beat_q;
  slot_t stage_slot;
  beats_t stage_q;

  assign wait_valid = {overrun_b.valid, overrun_a.valid, late.valid};

  always_comb begin
    logic found;
    wait_grant = '0;
    found = 1'b0;
    for (int offset = 0; offset < WAIT_PORTS; offset++) begin
      for (int port = 0; port < WAIT_PORTS; port++) begin
        if (!found && wait_valid[port]
            && (int'(rr_next_q) + offset == port || int'(rr_next_q) + offset == port + WAIT_PORTS)) begin
          wait_grant[port] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  assign held_select = held_lock_q ? (held_port_q & wait_valid) : wait_grant;
  assign held_write  = |held_select && !result.valid && !stage_busy_q;
  assign held_last   = (held_beat_q == BEAT_ADDR_W'(BEATS - 1));
  assign held_take   = held_write && held_last;

  always_comb begin
    held_record = late.record;
    if (held_select[1]) begin
      held_record = overrun_a.record;
    end
    if (held_select[2]) begin
      held_record = overrun_b.record;
    end
  end

  // Late, overrun and profile records never carry dump beats or a seed.
  always_comb begin
    held_output = held_record;
    held_output.dump_beats = '0;
    held_output.seed_seq = '0;
  end

  assign held_slot = held_record.seq[SLOT_W-1:0];
  assign held_beats = format_record(held_output);

  assign result.ready = 1'b1;
  assign late.ready = held_take && held_select[0];
  assign overrun_a.ready = held_take && held_select[1];
  assign overrun_b.ready = held_take && held_select[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_next_q   <= '0;
      held_lock_q <= 1'b0;
      held_port_q <= '0;
      held_beat_q <= '0;
    end else if (held_write) begin
      held_lock_q <= !held_last;
      held_port_q <= held_select;
      held_beat_q <= held_last ? '0 : held_beat_q + 1'b1;
      if (held_last) begin
        for (int port = 0; port < WAIT_PORTS; port++) begin
          if (held_select[port]) begin
            rr_next_q <= (port == WAIT_PORTS - 1) ? '0 : PORT_W'(port + 1);
          end
        end
      end
    end
  end

  // Result staging
  // The dump-beats field comes only from a bulk note, merged as the record
  // is read out.
  record_t result_record;
  logic [SEQ_W-1:0] stage_seq_q;

  always_comb begin
    result_record = result.record;
    result_record.dump_beats = '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_busy_q <= 1'b0;
      stage_beat_q <= '0;
    end else if (result.valid) begin
      stage_busy_q <= 1'b1;
      stage_beat_q <= '0;
    end else if (stage_busy_q) begin
      stage_busy_q <= (stage_beat_q != BEAT_ADDR_W'(BEATS - 1));
      stage_beat_q <= stage_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result.valid) begin
      stage_q     <= format_record(result_record);
      stage_seq_q <= result.record.seq;
    end else if (stage_busy_q) begin
      stage_q <= beats_t'(stage_q >> AXI_DATA_W);
    end
  end

  assign stage_slot = stage_seq_q[SLOT_W-1:0];

  // Accepted completion, at most one a clock
  logic cmpl_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_W-1:0] cmpl_seq;  // upper bits are a checker tap
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t cmpl_slot;
  logic cmpl_error;
  logic cmpl_overrun;
  logic [ID_W-1:0] cmpl_id;

  assign cmpl_take    = result.valid || held_take;
  assign cmpl_seq     = result.valid ? result.record.seq : held_record.seq;
  assign cmpl_slot    = cmpl_seq[SLOT_W-1:0];
  assign cmpl_error   = !result.valid;
  assign cmpl_overrun = held_take && !held_select[0];
  assign cmpl_id      = result.valid ? result.record.dwell_id : held_record.dwell_id;

  // RECORD BUFFER
  // One memory of BEATS x SLOTS words, the beat number above the slot.
  localparam int unsigned BUFFER_DEPTH = BEATS * SLOTS;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);

  logic ram_wr_en;
  logic [BUFFER_ADDR_W-1:0] ram_wr_addr;
  logic [AXI_DATA_W-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [BUFFER_ADDR_W-1:0] ram_rd_addr;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  always_comb begin
    ram_wr_en   = stage_busy_q || held_write;
    ram_wr_addr = BUFFER_ADDR_W'({held_beat_q, held_slot});
    ram_wr_data = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (held_beat_q == BEAT_ADDR_W'(beat)) begin
        ram_wr_data = held_beats[beat];
      end
    end
    if (stage_busy_q) begin
      ram_wr_addr = BUFFER_ADDR_W'({stage_beat_q, stage_slot});
      ram_wr_data = stage_q[0];
    end
  end

  fg_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  // Per-slot state kept in registers
  logic [SLOTS-1:0] complete_q;
  logic [SLOTS-1:0] error_q;
  logic [SLOTS-1:0][ID_W-1:0] dwell_id_q;

  always_ff @(posedge clk_i) begin
    if (cmpl_take) begin
      dwell_id_q[cmpl_slot] <= cmpl_id;
      error_q[cmpl_slot] <= cmpl_error;
    end
  end

  // BULK NOTES
  // A source may add to the note of a reserved record at any time until the
  // record is issued, which its hold guarantees. Flags are ORed and the count
  // is replaced. Only the flags in NOTE_FLAGS are kept.
  localparam int unsigned NOTE_W = $countones(NOTE_FLAGS);

  typedef logic [NOTE_W-1:0] note_t;

  function automatic note_t pack_note(input logic [FLAG_W-1:0] flags);
    note_t note;
    int unsigned index;
    note  = '0;
    index = 0;
    for (int flag = 0; flag < FLAG_W; flag++) begin
      if (NOTE_FLAGS[flag]) begin
        note[index] = flags[flag];
        index++;
      end
    end
    return note;
  endfunction

  function automatic logic [FLAG_W-1:0] unpack_note(input note_t note);
    logic [FLAG_W-1:0] flags;
    int unsigned index;
    flags = '0;
    index = 0;
    for (int flag = 0; flag < FLAG_W; flag++) begin
      if (NOTE_FLAGS[flag]) begin
        flags[flag] = note[index];
        index++;
      end
    end
    return flags;
  endfunction

  logic [BULK_SOURCES-1:0] note_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BULK_SOURCES-1:0][SEQ_W-1:0] note_seq;  // upper bits are a checker tap
  logic [BULK_SOURCES-1:0][FLAG_W-1:0] note_flags;  // only the NOTE_FLAGS bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BULK_SOURCES-1:0][DUMP_BEATS_W-1:0] note_count;
  slot_t alloc_slot;
  note_t [SLOTS-1:0] note_flags_q;
  note_t [SLOTS-1:0] note_flags_d;
  logic [SLOTS-1:0][DUMP_BEATS_W-1:0] note_count_q;
  logic [SLOTS-1:0][DUMP_BEATS_W-1:0] note_count_d;

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_note
    assign note_valid[source] = bulk[source].note_valid;
    assign note_seq[source]   = bulk[source].note_seq;
    assign note_flags[source] = bulk[source].note_flags;
    assign note_count[source] = bulk[source].note_count;
  end

  assign alloc_slot = alloc_ptr_q[SLOT_W-1:0];

  always_comb begin
    note_flags_d = note_flags_q;
    note_count_d = note_count_q;
    if (slot.alloc) begin
      note_flags_d[alloc_slot] = '0;
      note_count_d[alloc_slot] = '0;
    end
    for (int source = 0; source < BULK_SOURCES; source++) begin
      if (note_valid[source]) begin
        note_flags_d[note_seq[source][SLOT_W-1:0]] |= pack_note(note_flags[source]);
      end
    end
    if (note_valid[COUNT_SOURCE]) begin
      note_count_d[note_seq[COUNT_SOURCE][SLOT_W-1:0]] = note_count[COUNT_SOURCE];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      note_flags_q <= '0;
      note_count_q <= '0;
    end else begin
      note_flags_q <= note_flags_d;
      note_count_q <= note_count_d;
    end
  end

  // IN-ORDER COMMIT
  // The slot at the commit pointer commits when it completes in this clock
  // or has its complete bit. Completions may come in any order, so several
  // slots can wait with their bits set and then commit one a clock.
  slot_t commit_slot;
  logic commit_bypass;
  logic commit_error;
  logic [ID_W-1:0] commit_id;

  // The bypass is decided per port, beside the arbiter, so that the wide
  // record select stays off the commit path.
  logic result_match;
  logic [WAIT_PORTS-1:0] wait_match;

  assign commit_slot = commit_ptr_q[SLOT_W-1:0];
  assign result_match = (result.record.seq[SLOT_W-1:0] == commit_slot);
  assign wait_match = {
    overrun_b.record.seq[SLOT_W-1:0] == commit_slot,
    overrun_a.record.seq[SLOT_W-1:0] == commit_slot,
    late.record.seq[SLOT_W-1:0] == commit_slot
  };
  assign commit_bypass = (result.valid && result_match)
                      || (held_take && |(held_select & wait_match));

  assign commit_now = (commit_ptr_q != alloc_ptr_q) && (commit_bypass || complete_q[commit_slot]);
  assign commit_error = commit_bypass ? cmpl_error : error_q[commit_slot];
  assign commit_id = commit_bypass ? cmpl_id : dwell_id_q[commit_slot];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      complete_q   <= '0;
      commit_ptr_q <= '0;
    end else begin
      if (cmpl_take && !(commit_now && commit_bypass)) begin
        complete_q[cmpl_slot] <= 1'b1;
      end
      if (commit_now) begin
        complete_q[commit_slot] <= 1'b0;
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
    end
  end

  // Commit strobe, one clock after the commit
  logic commit_q;
  logic commit_error_q;
  logic [ID_W-1:0] commit_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_q       <= 1'b0;
      commit_error_q <= 1'b0;
      commit_id_q    <= '0;
    end else begin
      commit_q <= commit_now;
      if (commit_now) begin
        commit_error_q <= commit_error;
        commit_id_q    <= commit_id;
      end
    end
  end

  // Outputs that could start a transfer are held low in the clock that reset
  // is first seen, before the registers clear.
  assign res_strobe_o = commit_q && rst_ni;
  assign res_dwell_id_o = commit_id_q;
  assign res_error_o = commit_error_q;
  assign commit_o = commit_q;

  // Latency of a result, measured in the clock of its strobe. A result
  // commits in the clock it completes, so the strobe follows its completion.
  logic latency_arm_q;
  logic [31:0] end_cycle_q;
  logic latency_valid_q;
  logic [31:0] latency_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_arm_q   <= 1'b0;
      latency_valid_q <= 1'b0;
      latency_q       <= '0;
    end else begin
      latency_arm_q   <= result.valid;
      latency_valid_q <= latency_arm_q;
      if (latency_arm_q) begin
        latency_q <= cycle_i - end_cycle_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result.valid) begin
      end_cycle_q <= result.record.end_cycle;
    end
  end

  assign latency_o = latency_q;
  assign latency_valid_o = latency_valid_q;

  // Overrun event
  logic overrun_event_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overrun_event_q <= 1'b0;
    end else begin
      overrun_event_q <= cmpl_overrun;
    end
  end

  assign overrun_event_o = overrun_event_q;

  // RECORD SOURCE
  // Every committed record is in the buffer whole except a result whose
  // staged beats are still being written. Its sequence number holds back the
  // written pointer once the commit pointer has passed it, which the sign of
  // their difference tells.
  localparam int unsigned LEAD_W = SLOT_W + 2;

  logic [LEAD_W-1:0] stage_lead;
  logic stage_unwritten;
  logic [SLOT_W-1:0] head_slot_q;  // oldest record not yet retired

  assign stage_lead = LEAD_W'(commit_ptr_q - stage_seq_q);
  assign stage_unwritten = stage_busy_q && !stage_lead[LEAD_W-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_slot_q <= '0;
    end else if (retire) begin
      head_slot_q <= head_slot_q + 1'b1;
    end
  end

  assign ring.commit_seq = commit_ptr_q;
  assign ring.written_seq = stage_unwritten ? stage_seq_q : commit_ptr_q;
  assign ring.head_id = dwell_id_q[head_slot_q];
  assign ram_rd_en = ring.read;
  assign ram_rd_addr = BUFFER_ADDR_W'({ring.read_beat, ring.read_slot});

  // Note merge into beat 0, taken beside the RAM read so that only an OR
  // follows the memory. Every record takes its flags, which only results and
  // stage B overruns ever receive. The dump-beats count goes to results only.
  note_t merge_flags_q;
  logic [DUMP_BEATS_W-1:0] merge_count_q;
  record_t merge_record;

  always_ff @(posedge clk_i) begin
    if (ring.read) begin
      merge_flags_q <= '0;
      merge_count_q <= '0;
      if (ring.read_beat == '0) begin
        merge_flags_q <= note_flags_q[ring.read_slot];
        if (!error_q[ring.read_slot]) begin
          merge_count_q <= note_count_q[ring.read_slot];
        end
      end
    end
  end

  always_comb begin
    merge_record = '0;
    merge_record.flags = unpack_note(merge_flags_q);
    merge_record.dump_beats = merge_count_q;
  end

  assign ring.read_data = ram_rd_data | format_head(merge_record);

endmodule
