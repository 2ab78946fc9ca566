// Record buffer and ring writer testbench with a random memory slave.

// The scoreboard updates its own state in place at the clock edge, and only
// the signals that drive the unit use nonblocking assignments.
/* verilator lint_off BLKSEQ */

module tb_fg_dma
  import fg_pkg::*;
#(
    parameter int unsigned N     = 16,
    parameter int unsigned M_MAX = 6
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned MAX_RECORDS = 4096;
  localparam int unsigned TIMEOUT = 2_000_000;

  typedef enum int {
    KIND_RESULT,
    KIND_LATE,
    KIND_OVERRUN_A,
    KIND_OVERRUN_B
  } kind_e;

  // SETTINGS
  int records;  // dwells per phase
  int ring_log2;
  int tail_delay_max;
  int tail_hold;  // tail frozen until this many records wait
  int alloc_pct;
  int result_pct;
  int present_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int b_delay_max;
  int error_pct;
  int ring_toggle;
  int reset_mid;
  int failures;
  // spectrum dump
  int dump_pct;  // result dwells that request a dump, 0 leaves the dump port idle
  int dump_codes_min;
  int dump_codes_max;
  int dump_ii;  // clocks per code
  int dump_gap_max;  // clocks from a result to the next dump start
  int dump_strict;  // a dump starts only after the previous one has ended
  int stall_clocks;  // bus stalled from every dump start that finds its slot free
  int min_skipped;  // directed tests name the outcomes they must reach
  int min_overflow;
  int min_complete;
  int min_held;
  int min_interleaved;
  int min_dump_errors;
  int cut_exact;  // a dump stalled through its whole stream writes exactly the FIFO depth
  int profile_pct;  // late port completions sent as profile records
  int min_held_wait;  // longest wait of a held completion, in clocks
  int min_ahead;  // results completing behind a younger completed slot

  initial begin
    records = 300;
    ring_log2 = 16;
    tail_delay_max = 4;
    tail_hold = 0;
    alloc_pct = 50;
    result_pct = 40;
    present_pct = 50;
    aw_ready_pct = 60;
    w_ready_pct = 70;
    b_delay_max = 12;
    error_pct = 0;
    ring_toggle = 0;
    reset_mid = 0;
    failures = 0;
    dump_pct = 0;
    dump_codes_min = 1;
    dump_codes_max = 300;
    dump_ii = 1;
    dump_gap_max = 200;
    dump_strict = 1;
    stall_clocks = 0;
    min_skipped = 0;
    min_overflow = 0;
    min_complete = 0;
    min_held = 0;
    cut_exact = 0;
    profile_pct = 0;
    min_held_wait = 0;
    min_ahead = 0;
    min_interleaved = 0;
    min_dump_errors = 0;
    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("ring_log2=%d", ring_log2));
    void'($value$plusargs("tail_delay_max=%d", tail_delay_max));
    void'($value$plusargs("tail_hold=%d", tail_hold));
    void'($value$plusargs("alloc_pct=%d", alloc_pct));
    void'($value$plusargs("result_pct=%d", result_pct));
    void'($value$plusargs("present_pct=%d", present_pct));
    void'($value$plusargs("aw_ready_pct=%d", aw_ready_pct));
    void'($value$plusargs("w_ready_pct=%d", w_ready_pct));
    void'($value$plusargs("b_delay_max=%d", b_delay_max));
    void'($value$plusargs("error_pct=%d", error_pct));
    void'($value$plusargs("ring_toggle=%d", ring_toggle));
    void'($value$plusargs("reset_mid=%d", reset_mid));
    void'($value$plusargs("dump_pct=%d", dump_pct));
    void'($value$plusargs("dump_codes_min=%d", dump_codes_min));
    void'($value$plusargs("dump_codes_max=%d", dump_codes_max));
    void'($value$plusargs("dump_ii=%d", dump_ii));
    void'($value$plusargs("dump_gap_max=%d", dump_gap_max));
    void'($value$plusargs("dump_strict=%d", dump_strict));
    void'($value$plusargs("stall_clocks=%d", stall_clocks));
    void'($value$plusargs("min_skipped=%d", min_skipped));
    void'($value$plusargs("min_overflow=%d", min_overflow));
    void'($value$plusargs("min_complete=%d", min_complete));
    void'($value$plusargs("min_held=%d", min_held));
    void'($value$plusargs("min_interleaved=%d", min_interleaved));
    void'($value$plusargs("min_dump_errors=%d", min_dump_errors));
    void'($value$plusargs("cut_exact=%d", cut_exact));
    void'($value$plusargs("profile_pct=%d", profile_pct));
    void'($value$plusargs("min_held_wait=%d", min_held_wait));
    void'($value$plusargs("min_ahead=%d", min_ahead));
  end

  // INTERFACES
  logic clk;
  logic rst_n;
  logic [31:0] cycle;
  logic stall;  // memory accepts no address or data
  fg_slot_if slot ();
  fg_cmpl_if result ();
  fg_cmpl_if late ();
  fg_cmpl_if overrun_a ();
  fg_cmpl_if overrun_b ();
  fg_dump_if dump ();
  fg_export_if cov_export ();
  fg_axi_wr_if axi ();
  fg_stat_if stat ();
  logic res_strobe;
  logic [ID_W-1:0] res_dwell_id;
  logic res_error;

  // CONFIGURATION
  logic [AXI_ADDR_W-1:0] ring_base;
  logic ring_enable;
  logic [SEQ_W-1:0] tail;
  localparam logic [AXI_ADDR_W-1:0] DUMP_BASE = 40'h40_0000_3000;
  localparam logic [31:0] DUMP_STRIDE = 32'h0030_3000;  // 771 pages, so the index product carries

  // HARNESS
  fg_dma_harness #(
      .N    (N),
      .M_MAX(M_MAX)
  ) harness (
      .clk          (clk),
      .cycle        (cycle),
      .rst_n        (rst_n),
      .slot         (slot),
      .result       (result),
      .late         (late),
      .overrun_a    (overrun_a),
      .overrun_b    (overrun_b),
      .dump         (dump),
      .cov_export   (cov_export),
      .axi          (axi),
      .stat         (stat),
      .res_strobe   (res_strobe),
      .res_dwell_id (res_dwell_id),
      .res_error    (res_error),
      .ring_enable  (ring_enable),
      .ring_base    (ring_base),
      .ring_log2    (5'(ring_log2)),
      .tail         (tail),
      .dump_base    (DUMP_BASE),
      .dump_stride  (DUMP_STRIDE),
      .export_base  ('0),
      .export_stride('0),
      .aw_ready_pct (aw_ready_pct),
      .w_ready_pct  (w_ready_pct),
      .b_delay_max  (b_delay_max),
      .error_pct    (error_pct),
      .error_at     (1'b0),
      .error_addr   ('0),
      .stall        (stall)
  );

  // IDLE EXPORT PORT
  // The covariance export has its own directed testbench.
  assign cov_export.ahead = 1'b0;
  assign cov_export.ahead_seq = '0;
  assign cov_export.ahead_request = 1'b0;
  assign cov_export.take = 1'b0;
  assign cov_export.header_valid = 1'b0;
  assign cov_export.seq = '0;
  assign cov_export.dwell_id = '0;
  assign cov_export.flags = '0;
  assign cov_export.exponent = '0;
  assign cov_export.snapshots = '0;
  assign cov_export.start_time = '0;
  assign cov_export.end_time = '0;
  assign cov_export.entry_valid = 1'b0;
  assign cov_export.entry = '0;
  assign cov_export.entry_last = 1'b0;

  // RECORD IMAGE
  // Independent record formatter, from the record table of the interface
  // specification: fields are placed by their beat and bit offsets.
  typedef logic [BEATS*AXI_DATA_W-1:0] image_t;

  function automatic void place(inout image_t image, input int beat, input int bit_offset,
                                input int width, input logic [63:0] value);
    for (int i = 0; i < width; i++) begin
      image[beat*AXI_DATA_W+bit_offset+i] = value[i];
    end
  endfunction

  // The seed beat follows the polarization beats and is the record's last.
  initial begin
    if (2 + 2 * ((M_MAX + 1) / 2) + (N + 3) / 4 != BEATS - 1) begin
      $fatal(1, "record of %0d beats has no room for the seed beat alone", BEATS);
    end
  end

  // The end cycle is not part of the image.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic image_t expected_image(input record_t record);
    image_t image;
    int eig_beat;
    int pol_beat;
    int seed_beat;
    image = '0;
    place(image, 0, 0, 32, 64'(record.seq));
    place(image, 0, 32, 16, 64'(record.dwell_id));
    place(image, 0, 48, 16, 64'(record.flags));
    place(image, 0, 64, 4, 64'(record.sources));
    place(image, 0, 68, 4, 64'(record.dim));
    place(image, 0, 72, 6, 64'(record.exponent));
    place(image, 0, 80, 17, 64'(record.snapshots));
    place(image, 0, 112, 16, 64'(record.dump_beats));
    place(image, 1, 0, 64, record.start_time);
    place(image, 1, 64, 64, record.end_time);
    for (int j = 0; j < int'(M_MAX); j++) begin
      place(image, 2 + j / 2, 64 * (j % 2), 16, 64'(record.az[j]));
      place(image, 2 + j / 2, 64 * (j % 2) + 16, 16, 64'(record.el[j]));
      place(image, 2 + j / 2, 64 * (j % 2) + 32, 32, 64'(record.depth[j]));
    end
    eig_beat = 2 + (int'(M_MAX) + 1) / 2;
    for (int k = 0; k < int'(N); k++) begin
      place(image, eig_beat + k / 4, 32 * (k % 4), 32, 64'(record.eig[k]));
    end
    pol_beat = eig_beat + (int'(N) + 3) / 4;
    for (int j = 0; j < int'(M_MAX); j++) begin
      place(image, pol_beat + j / 2, 64 * (j % 2), 64, record.pol[j]);
    end
    seed_beat = pol_beat + (int'(M_MAX) + 1) / 2;
    place(image, seed_beat, 0, 32, 64'(record.seed_seq));
    return image;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sources give a seed number and the seeds-empty flag to track results only,
  // and neither flag to a late, overrun or profile record. The random seed of
  // those records stays, as the buffer must clear it.
  function automatic record_t shape_record(input record_t record, input kind_e kind);
    record_t shaped;
    shaped = record;
    if (kind != KIND_RESULT) begin
      shaped.flags[FLAG_TRACK] = 1'b0;
      shaped.flags[FLAG_SEEDS_EMPTY] = 1'b0;
    end else if (!shaped.flags[FLAG_TRACK]) begin
      shaped.flags[FLAG_SEEDS_EMPTY] = 1'b0;
      shaped.seed_seq = '0;
    end
    return shaped;
  endfunction

  // SCOREBOARD STATE
  record_t records_q[MAX_RECORDS];
  kind_e kinds_q[MAX_RECORDS];
  bit completed_q[MAX_RECORDS];
  logic [31:0] completed_cycle_q[MAX_RECORDS];
  int alloc_count;
  int oldest_open;
  int commit_count;
  int issue_count;
  int retire_count;
  int checked_count;
  int seed_checks = 0;  // track results checked with a nonzero seed
  int overrun_accepted;
  int overrun_events;
  int bus_errors_expected;
  int bus_errors_seen;
  int latency_checks;
  bit running;
  int pending_latency;
  logic [31:0] expected_latency;
  bit expect_bus_error;
  logic [1:0] expected_bus_resp;
  logic [AXI_ADDR_W-1:0] expected_bus_addr;
  logic [ID_W-1:0] expected_bus_id;
  bit ring_busy[int];  // ring index written and not yet freed
  int freed_count;
  logic [31:0] commit_cycle_q[MAX_RECORDS];

  // Dump state of each dwell
  bit dump_started_q[MAX_RECORDS];
  bit dump_request_q[MAX_RECORDS];
  bit dump_free_q[MAX_RECORDS];  // ring enabled and slot free at the start
  bit dump_streamed_q[MAX_RECORDS];  // last code sent, the result may complete
  int dump_codes_q[MAX_RECORDS];
  int dump_total_q[MAX_RECORDS];  // beats of the whole grid
  int dump_aw_q[MAX_RECORDS];  // bursts issued
  int dump_beats_q[MAX_RECORDS];  // beats claimed by those bursts
  int dump_b_q[MAX_RECORDS];  // responses
  logic [31:0] dump_last_b_q[MAX_RECORDS];
  bit record_issued_q[MAX_RECORDS];
  bit stalled_through_q[MAX_RECORDS];  // the bus was stalled until after the last code
  int dump_index_seq[int];  // dump slot index to the dwell that may write it

  // Outcome counts
  int dumps_requested;
  int dumps_skipped;
  int dumps_busy;
  int dumps_overflow;
  int dumps_complete;
  int dumps_held;
  int dumps_interleaved;
  int dump_errors;
  int exact_checks;

  // Bursts in address order, for the response check
  typedef struct {
    bit                    dump;
    int                    seq;
    logic [AXI_ADDR_W-1:0] addr;
    logic [ID_W-1:0]       dwell_id;
  } burst_t;
  burst_t bursts_q[$];
  int dump_live;  // latest dump that found its slot free

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
  endtask

  function automatic int ring_index(input int seq);
    return seq & ((1 << ring_log2) - 1);
  endfunction

  // DUMP IMAGE
  function automatic logic [PCODE_W-1:0] dump_code(input int seq, input int index);
    logic [31:0] h;
    h = 32'(seq) * 32'h9E37_79B1 + 32'(index) * 32'h85EB_CA77 + 32'h1234_5678;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    return h;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] dump_beat(input int seq, input int beat);
    logic [AXI_DATA_W-1:0] data;
    data = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * beat + lane < dump_codes_q[seq]) begin
        data[32*lane+:32] = dump_code(seq, 4 * beat + lane);
      end
    end
    return data;
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] dump_slot_addr(input int seq);
    return DUMP_BASE + AXI_ADDR_W'(ring_index(seq)) * AXI_ADDR_W'(DUMP_STRIDE);
  endfunction

  function automatic bit in_dump_area(input logic [AXI_ADDR_W-1:0] addr);
    return addr >= DUMP_BASE
        && addr < DUMP_BASE + (AXI_ADDR_W'(1) << ring_log2) * AXI_ADDR_W'(DUMP_STRIDE);
  endfunction

  // A sequence number indexes arrays of MAX_RECORDS entries, so its upper
  // bits are unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit dump_cut(input int seq);
    return dump_started_q[seq] && dump_request_q[seq] && dump_beats_q[seq] < dump_total_q[seq];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // DWELL MODEL: SLOT RESERVATION
  logic alloc;
  logic alloc_first;  // reservation in the first clock after reset
  assign slot.alloc = alloc || alloc_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc <= 1'b0;
      alloc_count = 0;
    end else begin
      if (slot.alloc) begin
        if (slot.next_seq != SEQ_W'(alloc_count)) begin
          fail($sformatf("next_seq %0d, expected %0d", slot.next_seq, alloc_count));
        end
        records_q[alloc_count]         = harness.random_record(SEQ_W'(alloc_count));
        completed_q[alloc_count]       = 1'b0;
        dump_started_q[alloc_count]    = 1'b0;
        dump_request_q[alloc_count]    = 1'b0;
        dump_free_q[alloc_count]       = 1'b0;
        dump_streamed_q[alloc_count]   = 1'b0;
        dump_codes_q[alloc_count]      = 0;
        dump_total_q[alloc_count]      = 0;
        dump_aw_q[alloc_count]         = 0;
        dump_beats_q[alloc_count]      = 0;
        dump_b_q[alloc_count]          = 0;
        record_issued_q[alloc_count]   = 1'b0;
        stalled_through_q[alloc_count] = 1'b0;
        if ($urandom_range(0, 99) < result_pct) begin
          kinds_q[alloc_count] = KIND_RESULT;
        end else begin
          kinds_q[alloc_count] = kind_e'($urandom_range(1, 3));
        end
        records_q[alloc_count] = shape_record(records_q[alloc_count], kinds_q[alloc_count]);
        alloc_count++;
      end
      alloc <= running && slot.free && !slot.alloc && (alloc_count < records) && ($urandom_range(
          0, 99
      ) < alloc_pct);
    end
  end

  // COMPLETION SOURCES
  // The three held ports complete reserved slots in random order. A result
  // completes only when every older slot has committed, as in the pipeline,
  // where a result follows the last late or overrun completion by thousands
  // of clocks. Results are at least a record's beat count apart, far less
  // than the shortest stage B.
  logic result_valid;
  logic [31:0] last_result_cycle;
  record_t result_record;
  logic [2:0] port_valid;
  record_t port_record[3];
  int port_seq[3];
  logic late_profile;
  int port_wait[3];  // clocks the presented completion has waited
  int held_wait_max;
  int results_ahead;

  assign result.valid = result_valid;
  assign result.kind = CMPL_RESULT;
  assign result.record = result_record;
  assign late.valid = port_valid[0];
  assign late.kind = late_profile ? CMPL_PROFILE : CMPL_LATE;
  assign late.record = port_record[0];
  assign overrun_a.valid = port_valid[1];
  assign overrun_a.kind = CMPL_OVERRUN;
  assign overrun_a.record = port_record[1];
  assign overrun_b.valid = port_valid[2];
  assign overrun_b.kind = CMPL_OVERRUN;
  assign overrun_b.record = port_record[2];

  function automatic bit port_ready(input int port);
    case (port)
      0: return late.ready;
      1: return overrun_a.ready;
      default: return overrun_b.ready;
    endcase
  endfunction

  function automatic bit presented(input int seq);
    for (int port = 0; port < 3; port++) begin
      if (port_valid[port] && port_seq[port] == seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      port_valid   <= '0;
      last_result_cycle = '0;
      late_profile <= 1'b0;
      held_wait_max = 0;
      results_ahead = 0;
      oldest_open = 0;
      overrun_accepted = 0;
      for (int port = 0; port < 3; port++) begin
        port_seq[port] = -1;
      end
    end else begin
      // Handshakes of the last clock
      if (result_valid) begin
        completed_q[result_record.seq] = 1'b1;
        completed_cycle_q[result_record.seq] = cycle;
        if (!result.ready) begin
          fail("result port not ready");
        end
      end
      for (int port = 0; port < 3; port++) begin
        if (port_valid[port] && !port_ready(port)) begin
          port_wait[port]++;
          if (port_wait[port] > held_wait_max) begin
            held_wait_max = port_wait[port];
          end
        end
        if (port_valid[port] && port_ready(port)) begin
          completed_q[port_seq[port]] = 1'b1;
          completed_cycle_q[port_seq[port]] = cycle;
          if (port != 0) begin
            overrun_accepted++;
          end
        end
      end
      while (oldest_open < alloc_count && completed_q[oldest_open]) begin
        oldest_open++;
      end

      // New completions
      result_valid <= 1'b0;
      if (oldest_open < alloc_count && kinds_q[oldest_open] == KIND_RESULT
          && (dump_pct == 0 || dump_streamed_q[oldest_open])
          && commit_count == oldest_open && !result_valid
          && cycle - last_result_cycle >= BEATS
          && ($urandom_range(
              0, 99
          ) < present_pct)) begin
        record_t record;
        record = records_q[oldest_open];
        record.end_cycle = cycle - $urandom_range(0, 40000);
        for (int seq = oldest_open + 1; seq < alloc_count; seq++) begin
          if (completed_q[seq]) begin
            results_ahead++;
            break;
          end
        end
        records_q[oldest_open] = record;
        result_valid  <= 1'b1;
        result_record <= record;
        last_result_cycle = cycle + 1;
      end
      for (int port = 0; port < 3; port++) begin
        if (port_valid[port] && port_ready(port)) begin
          port_valid[port] <= 1'b0;
          port_seq[port] = -1;
        end
        if (port_seq[port] < 0 && $urandom_range(0, 99) < present_pct) begin
          int candidates[$];
          candidates.delete();
          for (int seq = oldest_open; seq < alloc_count; seq++) begin
            if (!completed_q[seq] && int'(kinds_q[seq]) == port + 1 && !presented(seq)) begin
              candidates.push_back(seq);
            end
          end
          if (candidates.size() != 0) begin
            int pick;
            pick = candidates[$urandom_range(0, candidates.size()-1)];
            port_seq[port] = pick;
            port_wait[port] = 0;
            port_valid[port]  <= 1'b1;
            port_record[port] <= records_q[pick];
            if (port == 0) begin
              late_profile <= ($urandom_range(0, 99) < profile_pct);
            end
          end
        end
      end
    end
  end

  // COMMIT MONITOR
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_count = 0;
      pending_latency = 0;
      latency_checks = 0;
      overrun_events = 0;
    end else begin
      if (stat.overrun_event) begin
        overrun_events++;
      end
      if (stat.latency_valid) begin
        if (pending_latency == 0) begin
          fail("latency without a result");
        end else if (stat.latency != expected_latency) begin
          fail($sformatf("latency %0d, expected %0d", stat.latency, expected_latency));
        end
        pending_latency = 0;
        latency_checks++;
      end
      if (res_strobe) begin
        int seq;
        seq = commit_count;
        if (seq >= alloc_count || !completed_q[seq]) begin
          fail($sformatf("commit of slot %0d before it completed", seq));
        end else begin
          if (res_dwell_id != records_q[seq].dwell_id
              || res_error != (kinds_q[seq] != KIND_RESULT)) begin
            fail($sformatf("commit %0d: id %h error %0d", seq, res_dwell_id, res_error));
          end
          if (stat.commit != 1'b1) begin
            fail("stat.commit differs from the result strobe");
          end
          if (kinds_q[seq] == KIND_RESULT) begin
            if (completed_cycle_q[seq] + 1 != cycle) begin
              fail($sformatf(
                   "result %0d strobed %0d clocks after its completion",
                   seq,
                   cycle - completed_cycle_q[seq]
                   ));
            end
            expected_latency = cycle - records_q[seq].end_cycle;
            pending_latency  = 1;
          end
        end
        commit_cycle_q[seq] = cycle;
        commit_count++;
      end
    end
  end

  // RING MONITOR
  // Every record address phase must hit the ring index of the next record,
  // inside the window software has freed, and never an index still unread.
  // Dump bursts must fill their slot from the start in order, and a record
  // is issued only after the last response of its own dump.
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count = 0;
      retire_count = 0;
      bus_errors_expected = 0;
      bus_errors_seen = 0;
      expect_bus_error = 1'b0;
      freed_count = 0;
      ring_busy.delete();
      dump_index_seq.delete();
      bursts_q.delete();
      dump_live = -1;
    end else begin
      if (expect_bus_error) begin
        if (!stat.bus_error || stat.bus_resp != expected_bus_resp
            || stat.bus_addr != expected_bus_addr || stat.bus_id != expected_bus_id) begin
          fail("bus error report");
        end
        expect_bus_error = 1'b0;
      end else if (stat.bus_error) begin
        fail("bus error with no error response");
      end
      if (stat.bus_error) begin
        bus_errors_seen++;
      end
      if (stat.ring_head != SEQ_W'(retire_count) || stat.ring_issue != SEQ_W'(issue_count)) begin
        fail("ring pointers differ from the bus");
      end

      while (freed_count < checked_count) begin
        ring_busy.delete(ring_index(freed_count));
        freed_count++;
      end

      // A dump start, judged with the tail and enable the unit sees
      if (dump.start) begin
        int seq;
        seq = int'(dump.seq);
        dump_free_q[seq] = ring_enable && (dump.seq - tail) < (SEQ_W'(1) << ring_log2);
        if (dump.request && dump_free_q[seq]) begin
          dump_index_seq[ring_index(seq)] = seq;
          dump_live = seq;
        end
      end

      if (axi.awvalid && !in_dump_area(axi.awaddr) && issue_count < alloc_count) begin
        int seq;
        seq = issue_count;
        if (dump_started_q[seq] && !dump_streamed_q[seq]) begin
          fail($sformatf("record %0d offered while its dump streams", seq));
        end else if (dump_b_q[seq] != dump_aw_q[seq]) begin
          fail($sformatf("record %0d offered before the last response of its dump", seq));
        end
      end

      if (axi.awvalid && axi.awready) begin
        burst_t burst;
        burst.addr = axi.awaddr;
        if (in_dump_area(axi.awaddr)) begin
          int index;
          int seq;
          logic [AXI_ADDR_W-1:0] expected_addr;
          index = int'((axi.awaddr - DUMP_BASE) / AXI_ADDR_W'(DUMP_STRIDE));
          if (!dump_index_seq.exists(index)) begin
            fail($sformatf("dump burst at %h for no started dump", axi.awaddr));
            seq = 0;
          end else begin
            seq = dump_index_seq[index];
          end
          expected_addr = dump_slot_addr(seq) + AXI_ADDR_W'(dump_beats_q[seq] * 16);
          if (axi.awaddr != expected_addr) begin
            fail($sformatf("dump %0d burst at %h, expected %h", seq, axi.awaddr, expected_addr));
          end
          if (dump_beats_q[seq] % 16 != 0 || int'(axi.awlen) > 15) begin
            fail(
                $sformatf(
                "dump %0d burst of %0d beats after %0d beats", seq, axi.awlen + 1, dump_beats_q[seq]
                ));
          end
          if (dump_beats_q[seq] + int'(axi.awlen) + 1 > dump_total_q[seq]) begin
            fail($sformatf("dump %0d writes beyond its grid", seq));
          end
          if (record_issued_q[seq]) begin
            fail($sformatf("dump %0d burst after its record", seq));
          end
          dump_aw_q[seq]++;
          dump_beats_q[seq] += int'(axi.awlen) + 1;
          burst.dump     = 1'b1;
          burst.seq      = seq;
          burst.dwell_id = records_q[seq].dwell_id;
        end else begin
          int index;
          logic [AXI_ADDR_W-1:0] expected_addr;
          index = ring_index(issue_count);
          expected_addr = ring_base + AXI_ADDR_W'(index) * RECORD_BYTES;
          if (axi.awaddr != expected_addr) begin
            fail($sformatf("record %0d at %h, expected %h", issue_count, axi.awaddr, expected_addr
                 ));
          end
          if (axi.awlen != 8'(BEATS - 1)) begin
            fail($sformatf("record %0d burst of %0d beats", issue_count, axi.awlen + 1));
          end
          if (issue_count >= commit_count) begin
            fail("record issued before it committed");
          end
          if (SEQ_W'(issue_count) - tail >= (SEQ_W'(1) << ring_log2)) begin
            fail($sformatf("record %0d issued with tail %0d", issue_count, tail));
          end
          if (ring_busy.exists(index)) begin
            fail($sformatf("ring index %0d written twice before it was freed", index));
          end
          if (dump_aw_q[issue_count] != 0 && commit_cycle_q[issue_count]
              < dump_last_b_q[issue_count]) begin
            dumps_held++;
          end
          if (dump_live >= 0 && dump_live != issue_count && dump_aw_q[dump_live] != 0
              && !record_issued_q[dump_live]) begin
            dumps_interleaved++;
          end
          ring_busy[index]             = 1'b1;
          record_issued_q[issue_count] = 1'b1;
          burst.dump                   = 1'b0;
          burst.seq                    = issue_count;
          burst.dwell_id               = records_q[issue_count].dwell_id;
          issue_count++;
        end
        bursts_q.push_back(burst);
      end

      if (axi.bvalid && axi.bready) begin
        burst_t burst;
        if (bursts_q.size() == 0) begin
          fail("write response with no burst");
        end else begin
          burst = bursts_q.pop_front();
          if (axi.bresp[1]) begin
            expect_bus_error  = 1'b1;
            expected_bus_resp = axi.bresp;
            expected_bus_addr = burst.addr;
            expected_bus_id   = burst.dwell_id;
            bus_errors_expected++;
            if (burst.dump) begin
              dump_errors++;
            end
          end
          if (burst.dump) begin
            dump_b_q[burst.seq]++;
            dump_last_b_q[burst.seq] = cycle;
          end else begin
            if (burst.seq != retire_count) begin
              fail("record responses out of order");
            end
            retire_count++;
          end
        end
      end
    end
  end

  // ADDRESS TO DATA SPACING
  logic [31:0] aw_clock_q[$];
  int w_beat;
  int data_lead_min;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_clock_q.delete();
      w_beat = 0;
      data_lead_min = 1000;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_clock_q.push_back(cycle);
      end
      if (axi.wvalid && w_beat == 0) begin
        if (aw_clock_q.size() == 0 || aw_clock_q[0] >= cycle) begin
          fail("write data before its address handshake");
        end else if (int'(cycle - aw_clock_q[0]) < data_lead_min) begin
          data_lead_min = int'(cycle - aw_clock_q[0]);
        end
      end
      if (axi.wvalid && axi.wready) begin
        w_beat = axi.wlast ? 0 : w_beat + 1;
        if (axi.wlast) begin
          void'(aw_clock_q.pop_front());
        end
      end
    end
  end

  // DUMP CHECK
  // A dump that found its slot free holds a prefix of whole beats in grid
  // order, all of them unless it was cut. A skipped dump writes nothing.
  task automatic check_dump(input int seq);
    if (!dump_started_q[seq] || !dump_request_q[seq]) begin
      if (dump_aw_q[seq] != 0) begin
        fail($sformatf("dwell %0d wrote a dump it did not request", seq));
      end
      return;
    end
    dumps_requested++;
    if (!dump_free_q[seq]) begin
      dumps_skipped++;
      if (dump_aw_q[seq] != 0) begin
        fail($sformatf("dump %0d written although its ring slot was not free", seq));
      end
      return;
    end
    if (dump_cut(seq) && dump_beats_q[seq] == 0) begin
      // the previous dump had not ended
      dumps_busy++;
      if (dump_strict != 0) begin
        fail($sformatf("dump %0d skipped after the previous one had ended", seq));
      end
    end else if (dump_cut(seq)) begin
      dumps_overflow++;
      if (dump_strict != 0 && stall_clocks == 0) begin
        fail($sformatf("dump %0d cut with a free slot and a moving bus", seq));
      end
    end else begin
      dumps_complete++;
      if (stall_clocks != 0 && dump_codes_q[seq] > 4 * (64 + 1)) begin
        fail($sformatf("dump %0d of %0d codes not cut under a stalled bus", seq, dump_codes_q[seq]
             ));
      end
    end
    // The FIFO holds exactly 64 beats and nothing drains it while awready
    // is low, so a stall through the whole stream leaves exactly 64 beats,
    // and the slot beyond them untouched.
    if (cut_exact != 0 && stalled_through_q[seq]) begin
      int expected_beats;
      expected_beats = (dump_total_q[seq] < 64) ? dump_total_q[seq] : 64;
      exact_checks++;
      if (dump_beats_q[seq] != expected_beats) begin
        fail($sformatf(
             "dump %0d stalled through its stream wrote %0d beats, expected %0d",
             seq,
             dump_beats_q[seq],
             expected_beats
             ));
      end
      if (seq < (1 << ring_log2)) begin
        for (int beat = expected_beats; beat < dump_total_q[seq]; beat++) begin
          if (harness.written(dump_slot_addr(seq), beat)) begin
            fail($sformatf("dump %0d beat %0d written beyond the cut", seq, beat));
            break;
          end
        end
      end
    end
    for (int beat = 0; beat < dump_beats_q[seq]; beat++) begin
      logic [AXI_DATA_W-1:0] seen;
      seen = harness.read_word(dump_slot_addr(seq), beat);
      if (seen !== dump_beat(seq, beat)) begin
        fail($sformatf("dump %0d beat %0d is %h, expected %h", seq, beat, seen, dump_beat(seq, beat)
             ));
        break;
      end
    end
  endtask

  // DUMP SOURCE
  // Plays the search stage: one dump start per result dwell in sequence
  // order, each after the previous result has completed, then the coarse
  // codes, and only then may the result complete.
  logic dump_start_d;
  logic dump_request_d;
  logic [SEQ_W-1:0] dump_seq_d;
  logic [ID_W-1:0] dump_id_d;
  logic dump_valid_d;
  logic [PCODE_W-1:0] dump_code_d;
  logic dump_last_d;
  int dump_next;  // lowest sequence number not yet considered
  int dump_prev;  // last dwell given a start
  int dump_streaming;  // dwell whose codes are sent, or -1
  int dump_sent;
  int dump_delay;
  int dump_wait;
  int stall_left;

  assign dump.start = dump_start_d;
  assign dump.request = dump_request_d;
  assign dump.seq = dump_seq_d;
  assign dump.dwell_id = dump_id_d;
  assign dump.valid = dump_valid_d;
  assign dump.code = dump_code_d;
  assign dump.last = dump_last_d;

  function automatic bit previous_done();
    if (dump_prev < 0 || !dump_request_q[dump_prev] || !dump_free_q[dump_prev]) begin
      return 1'b1;
    end
    return record_issued_q[dump_prev] || (dump_beats_q[dump_prev] == dump_total_q[dump_prev]
        && dump_b_q[dump_prev] == dump_aw_q[dump_prev]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_start_d   <= 1'b0;
      dump_valid_d   <= 1'b0;
      dump_last_d    <= 1'b0;
      dump_request_d <= 1'b0;
      stall          <= 1'b0;
      dump_next = 0;
      dump_prev = -1;
      dump_streaming = -1;
      dump_wait = 0;
      stall_left = 0;
    end else begin
      dump_start_d <= 1'b0;
      dump_valid_d <= 1'b0;
      dump_last_d  <= 1'b0;

      // The stall begins with the start pulse that finds the slot free.
      if (dump.start && dump.request && ring_enable
          && (dump.seq - tail) < (SEQ_W'(1) << ring_log2) && stall_clocks > 0) begin
        stall_left = stall_clocks;
      end
      if (stall_left > 0) begin
        stall_left--;
      end
      stall <= (stall_left > 0);

      if (dump_streaming >= 0) begin
        if (dump_delay > 0) begin
          dump_delay--;
        end else begin
          dump_valid_d <= 1'b1;
          dump_code_d  <= dump_code(dump_streaming, dump_sent);
          dump_last_d  <= (dump_sent == dump_codes_q[dump_streaming] - 1);
          dump_sent++;
          dump_delay = dump_ii - 1;
          if (dump_sent == dump_codes_q[dump_streaming]) begin
            stalled_through_q[dump_streaming] = (stall_left > 2);
            dump_streamed_q[dump_streaming] = 1'b1;
            dump_streaming = -1;
          end
        end
      end else if (dump_pct > 0 && running) begin
        while (dump_next < alloc_count && kinds_q[dump_next] != KIND_RESULT) begin
          dump_next++;
        end
        // The unit ends a dump a few clocks after its last response.
        if (dump_strict != 0 && !previous_done() && dump_wait < 4) begin
          dump_wait = 4;
        end
        if (dump_next < alloc_count && (dump_prev < 0 || completed_q[dump_prev])
            && (dump_strict == 0 || previous_done())) begin
          if (dump_wait > 0) begin
            dump_wait--;
          end else begin
            int seq;
            seq = dump_next;
            dump_started_q[seq] = 1'b1;
            dump_request_q[seq] = ($urandom_range(0, 99) < dump_pct);
            dump_codes_q[seq] = $urandom_range(dump_codes_min, dump_codes_max);
            dump_total_q[seq] = (dump_codes_q[seq] + 3) / 4;
            records_q[seq].flags[FLAG_DUMP_CUT] = 1'b0;
            dump_start_d   <= 1'b1;
            dump_request_d <= dump_request_q[seq];
            dump_seq_d     <= SEQ_W'(seq);
            dump_id_d      <= records_q[seq].dwell_id;
            if (dump_request_q[seq]) begin
              dump_streaming = seq;
              dump_sent = 0;
              dump_delay = $urandom_range(1, 70);
            end else begin
              dump_streamed_q[seq] = 1'b1;
            end
            dump_prev = seq;
            dump_next++;
            dump_wait = $urandom_range(0, dump_gap_max);
          end
        end
      end
    end
  end

  // SOFTWARE MODEL
  // Reads each retired record from memory, checks it and frees it after a
  // random delay, or in batches once tail_hold records wait.
  int tail_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      checked_count = 0;
      tail_wait = 0;
    end else if (checked_count < retire_count) begin
      if (tail_hold > 0 && (alloc_count - checked_count) < tail_hold && alloc_count < records) begin
        tail_wait = 0;
      end else if (tail_wait > 0) begin
        tail_wait--;
      end else begin
        image_t expected;
        image_t seen;
        int index;
        record_t record;
        index  = ring_index(checked_count);
        record = records_q[checked_count];
        if (dump_cut(checked_count)) begin
          record.flags[FLAG_DUMP_CUT] = 1'b1;
        end
        record.dump_beats = '0;
        if (dump_started_q[checked_count] && dump_request_q[checked_count]) begin
          record.dump_beats = DUMP_BEATS_W'(dump_beats_q[checked_count]);
        end
        if (kinds_q[checked_count] != KIND_RESULT) begin
          record.seed_seq = '0;
        end else if (record.seed_seq != '0) begin
          seed_checks++;
        end
        expected = expected_image(record);
        check_dump(checked_count);
        for (int beat = 0; beat < int'(BEATS); beat++) begin
          seen[beat*AXI_DATA_W+:AXI_DATA_W] = harness.ring_word(index, beat);
        end
        if (seen !== expected) begin
          fail($sformatf("record %0d in memory differs from its expected image", checked_count));
          for (int beat = 0; beat < int'(BEATS); beat++) begin
            $display("  beat %0d seen %h expected %h", beat, seen[beat*AXI_DATA_W+:AXI_DATA_W],
                     expected[beat*AXI_DATA_W+:AXI_DATA_W]);
          end
        end
        checked_count++;
        tail <= SEQ_W'(checked_count);
        tail_wait = $urandom_range(0, tail_delay_max);
      end
    end
  end

  // RING ENABLE
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_enable <= 1'b1;
    end else if (ring_toggle != 0 && $urandom_range(0, 199) == 0) begin
      ring_enable <= !ring_enable;
    end else if (!ring_enable && $urandom_range(0, 49) == 0) begin
      ring_enable <= 1'b1;
    end
  end

  // SEQUENCE
  task automatic run_phase(input int stop_after);
    int start;
    start   = int'(cycle);
    running = 1'b1;
    while (checked_count < records && int'(cycle) - start < int'(TIMEOUT)) begin
      @(posedge clk);
      if (stop_after > 0 && int'(cycle) - start >= stop_after) begin
        return;
      end
    end
    if (checked_count < records) begin
      fail($sformatf(
           "time-out: %0d reserved, %0d committed, %0d issued, %0d retired, %0d checked",
           alloc_count,
           commit_count,
           issue_count,
           retire_count,
           checked_count
           ));
    end
  endtask

  task automatic final_checks();
    repeat (20) @(posedge clk);
    if (commit_count != records || issue_count != records || retire_count != records) begin
      fail($sformatf(
           "%0d committed, %0d issued, %0d retired of %0d",
           commit_count,
           issue_count,
           retire_count,
           records
           ));
    end
    if (overrun_events != overrun_accepted) begin
      fail($sformatf(
           "%0d overrun events for %0d overrun completions", overrun_events, overrun_accepted));
    end
    if (bus_errors_seen != bus_errors_expected) begin
      fail("bus error count");
    end
    if (stat.slots_free != (SLOT_W + 1)'(SLOTS) || !slot.free) begin
      fail("slots not all free at the end");
    end
    $display("dwells %0d, results with latency %0d, overruns %0d, bus errors %0d", records,
             latency_checks, overrun_events, bus_errors_seen);
    $display("first data beat at least %0d clocks after its address handshake", data_lead_min);
    $display("dumps requested %0d: complete %0d, cut %0d, %s %0d, %s %0d", dumps_requested,
             dumps_complete, dumps_overflow, "skipped for the ring", dumps_skipped,
             "skipped behind the previous dump", dumps_busy);
    $display("held completion waited up to %0d clocks, %0d results behind a younger completion",
             held_wait_max, results_ahead);
    $display("dumps with an exact cut check %0d", exact_checks);
    $display("track results with a seed number checked %0d", seed_checks);
    $display("records held for their dump %0d, %s %0d, %s %0d", dumps_held,
             "records between dump bursts", dumps_interleaved, "dump error responses", dump_errors);
    if (dumps_skipped < min_skipped || dumps_overflow < min_overflow
        || dumps_complete < min_complete || dumps_held < min_held
        || dumps_interleaved < min_interleaved || dump_errors < min_dump_errors
        || held_wait_max < min_held_wait || results_ahead < min_ahead
        || (cut_exact != 0 && exact_checks < min_overflow)) begin
      fail("a dump outcome this test must reach was not reached");
    end
    if (seed_checks == 0) begin
      fail("no record with a seed number was checked");
    end
  endtask

  initial begin
    running = 1'b0;
    alloc_first = 1'b0;
    ring_base = 40'h12_3456_7800;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_mid != 0) begin
      run_phase(int'($urandom_range(2000, 6000)));
      running = 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      if (axi.awvalid || axi.wvalid || axi.bready || res_strobe) begin
        fail("master active during reset");
      end
      rst_n <= 1'b1;
      alloc_first <= 1'b1;
      ring_base = 40'h00_0001_0000;
      running   = 1'b1;
      @(posedge clk);
      alloc_first <= 1'b0;
    end
    run_phase(0);
    running = 1'b0;
    final_checks();

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
