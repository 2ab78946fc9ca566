// Directed covariance export cases on the record writer with a random memory slave.

// The scoreboard updates its own state in place at the clock edge, and only
// the signals that drive the unit use nonblocking assignments.
/* verilator lint_off BLKSEQ */

module tb_fg_dma_export
  import fg_pkg::*;
#(
    parameter int unsigned N     = 16,
    parameter int unsigned M_MAX = 6
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned EXPORT_BEATS = export_beats(N);
  localparam int unsigned BURSTS = (EXPORT_BEATS + 15) / 16;
  localparam int unsigned MAX_DWELLS = 64;
  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 40'h12_3456_7800;
  localparam logic [AXI_ADDR_W-1:0] DUMP_BASE = 40'h40_0000_3000;
  localparam logic [31:0] DUMP_STRIDE = 32'h0030_3000;
  localparam logic [AXI_ADDR_W-1:0] EXPORT_BASE = 40'h7F_FFF0_0000;  // slots wrap the address space
  localparam logic [31:0] EXPORT_STRIDE = 32'h0002_1000;

  typedef enum int {
    AREA_RING,
    AREA_DUMP,
    AREA_EXPORT
  } area_e;

  // SETTINGS
  string test_case;
  int failures;
  int aw_ready_pct;
  int w_ready_pct;
  int b_delay_max;

  // INTERFACES
  logic clk;
  logic rst_n;
  logic [31:0] cycle;
  fg_slot_if slot ();
  fg_cmpl_if result ();
  fg_cmpl_if late ();
  fg_cmpl_if overrun_a ();
  fg_cmpl_if overrun_b ();
  fg_dump_if dump ();
  fg_export_if cov_export ();
  fg_axi_wr_if axi ();
  fg_stat_if stat ();
  logic stall;
  logic error_at;
  logic [AXI_ADDR_W-1:0] error_addr;

  // CONFIGURATION
  logic ring_enable;
  logic [SEQ_W-1:0] tail;
  int ring_log2;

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
      .res_strobe   (),
      .res_dwell_id (),
      .res_error    (),
      .ring_enable  (ring_enable),
      .ring_base    (RING_BASE),
      .ring_log2    (5'(ring_log2)),
      .tail         (tail),
      .dump_base    (DUMP_BASE),
      .dump_stride  (DUMP_STRIDE),
      .export_base  (EXPORT_BASE),
      .export_stride(EXPORT_STRIDE),
      .aw_ready_pct (aw_ready_pct),
      .w_ready_pct  (w_ready_pct),
      .b_delay_max  (b_delay_max),
      .error_pct    (0),
      .error_at     (error_at),
      .error_addr   (error_addr),
      .stall        (stall)
  );

  // SLOT ADDRESSES
  function automatic int ring_index(input int seq);
    return seq & ((1 << ring_log2) - 1);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] export_slot(input int seq);
    return EXPORT_BASE + AXI_ADDR_W'(ring_index(seq)) * AXI_ADDR_W'(EXPORT_STRIDE);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] dump_slot(input int seq);
    return DUMP_BASE + AXI_ADDR_W'(ring_index(seq)) * AXI_ADDR_W'(DUMP_STRIDE);
  endfunction

  // DWELL STATE
  record_t records_q[MAX_DWELLS];
  logic [ACC_W-1:0] entries_q[MAX_DWELLS][ENTRIES];
  bit export_asked_q[MAX_DWELLS];
  bit export_taken_q[MAX_DWELLS];  // take pulse sent
  bit export_expected_q[MAX_DWELLS];  // the rule accepts it
  bit export_error_q[MAX_DWELLS];
  logic [31:0] take_cycle_q[MAX_DWELLS];
  int export_aw_q[MAX_DWELLS];
  int export_b_q[MAX_DWELLS];
  logic [31:0] export_final_q[MAX_DWELLS];  // clock of the last response
  int dump_codes_q[MAX_DWELLS];
  int dump_aw_beats_q[MAX_DWELLS];
  int dump_b_open_q[MAX_DWELLS];
  logic [31:0] dump_final_q[MAX_DWELLS];
  bit record_issued_q[MAX_DWELLS];
  bit overrun_q[MAX_DWELLS];
  int alloc_count;
  int retire_count;
  int checked_count;
  int skips_expected;
  int skips_seen;
  int errors_expected;
  int errors_seen;

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
  endtask

  function automatic record_t random_record(input int seq);
    record_t record;
    record = harness.random_record(SEQ_W'(seq));
    record.flags[FLAG_DUMP_CUT] = 1'b0;
    record.flags[FLAG_EXPORT_SKIP] = 1'b0;
    record.flags[FLAG_EXPORT_ERROR] = 1'b0;
    record.dump_beats = '0;
    record.flags[FLAG_TRACK] = 1'b0;
    record.flags[FLAG_SEEDS_EMPTY] = 1'b0;
    record.seed_seq = '0;
    return record;
  endfunction

  // Export image from the stimulus, by the layout table of the specification
  function automatic logic [AXI_DATA_W-1:0] export_word(input int seq, input int beat);
    logic [AXI_DATA_W-1:0] word;
    record_t record;
    record = records_q[seq];
    word   = '0;
    if (beat == 0) begin
      word[31:0]  = record.seq;
      word[47:32] = record.dwell_id;
      word[63:48] = record.flags & 16'h00FC;
      word[77:72] = record.exponent;
      word[96:80] = record.snapshots;
    end else if (beat == 1) begin
      word[63:0]   = record.start_time;
      word[127:64] = record.end_time;
    end else begin
      for (int half = 0; half < 2; half++) begin
        int k;
        k = 2 * (beat - 2) + half;
        if (k < int'(ENTRIES)) begin
          word[64*half+:64] = {{(64 - ACC_W) {entries_q[seq][k][ACC_W-1]}}, entries_q[seq][k]};
        end
      end
    end
    return word;
  endfunction

  // SLOT RESERVATION
  logic alloc;

  assign slot.alloc = alloc;

  // With more set, alloc stays raised for a reservation that follows at once,
  // so that it is not written twice in one time step.
  task automatic reserve(output int seq, input bit more = 1'b0);
    alloc <= 1'b1;
    @(posedge clk);
    if (!more) begin
      alloc <= 1'b0;
    end
    seq = alloc_count;
    if (slot.next_seq != SEQ_W'(alloc_count)) begin
      fail($sformatf("next_seq %0d, expected %0d", slot.next_seq, alloc_count));
    end
    records_q[seq] = random_record(seq);
    for (int k = 0; k < int'(ENTRIES); k++) begin
      entries_q[seq][k] = ACC_W'({$urandom(), $urandom()});
    end
    export_asked_q[seq] = 1'b0;
    export_taken_q[seq] = 1'b0;
    export_expected_q[seq] = 1'b0;
    export_error_q[seq] = 1'b0;
    export_aw_q[seq] = 0;
    export_b_q[seq] = 0;
    export_final_q[seq] = '0;
    dump_codes_q[seq] = 0;
    dump_aw_beats_q[seq] = 0;
    dump_b_open_q[seq] = 0;
    dump_final_q[seq] = '0;
    record_issued_q[seq] = 1'b0;
    overrun_q[seq] = 1'b0;
    alloc_count++;
  endtask

  // COMPLETIONS
  logic result_valid;
  record_t result_record;

  assign result.valid = result_valid;
  assign result.kind = CMPL_RESULT;
  assign result.record = result_record;
  assign late.valid = 1'b0;
  assign late.kind = CMPL_LATE;
  assign late.record = '0;
  assign overrun_a.valid = 1'b0;
  assign overrun_a.kind = CMPL_OVERRUN;
  assign overrun_a.record = '0;
  assign overrun_b.kind = CMPL_OVERRUN;

  logic overrun_valid;
  record_t overrun_record;

  assign overrun_b.valid  = overrun_valid;
  assign overrun_b.record = overrun_record;

  task automatic complete_result(input int seq);
    result_valid  <= 1'b1;
    result_record <= records_q[seq];
    @(posedge clk);
    result_valid <= 1'b0;
    repeat (BEATS) @(posedge clk);
  endtask

  task automatic complete_overrun(input int seq);
    record_t record;
    record = records_q[seq];
    record.flags[FLAG_OVERRUN] = 1'b1;
    records_q[seq] = record;
    overrun_q[seq] = 1'b1;
    overrun_valid  <= 1'b1;
    overrun_record <= record;
    @(posedge clk);
    for (int clock = 0; clock < 100000 && !overrun_b.ready; clock++) begin
      @(posedge clk);
    end
    overrun_valid <= 1'b0;
  endtask

  // COVARIANCE STREAM
  // ahead in the clock before the take, the header two clocks after it and
  // the entries straight after the header. The tail may be written so that
  // the new value shows tail_lead clocks before the take.
  logic ahead;
  logic [SEQ_W-1:0] ahead_seq;
  logic ahead_request;
  logic take;
  logic header_valid;
  logic entry_valid;
  logic [ACC_W-1:0] entry;
  logic entry_last;
  record_t header;

  assign cov_export.ahead = ahead;
  assign cov_export.ahead_seq = ahead_seq;
  assign cov_export.ahead_request = ahead_request;
  assign cov_export.take = take;
  assign cov_export.header_valid = header_valid;
  assign cov_export.seq = header.seq;
  assign cov_export.dwell_id = header.dwell_id;
  assign cov_export.flags = header.flags;
  assign cov_export.exponent = header.exponent;
  assign cov_export.snapshots = header.snapshots;
  assign cov_export.start_time = header.start_time;
  assign cov_export.end_time = header.end_time;
  assign cov_export.entry_valid = entry_valid;
  assign cov_export.entry = entry;
  assign cov_export.entry_last = entry_last;

  task automatic stream(input int seq, input bit request, input int tail_lead,
                        input logic [SEQ_W-1:0] new_tail);
    export_asked_q[seq] = request;
    if (tail_lead == 2) begin
      tail <= new_tail;
      @(posedge clk);
    end
    ahead         <= 1'b1;
    ahead_seq     <= SEQ_W'(seq);
    ahead_request <= request;
    if (tail_lead == 1) begin
      tail <= new_tail;
    end
    @(posedge clk);
    ahead <= 1'b0;
    take  <= 1'b1;
    if (tail_lead == 0) begin
      tail <= new_tail;
    end
    @(posedge clk);
    take <= 1'b0;
    @(posedge clk);
    header_valid <= 1'b1;
    header       <= records_q[seq];
    @(posedge clk);
    header_valid <= 1'b0;
    for (int k = 0; k < int'(ENTRIES); k++) begin
      entry_valid <= 1'b1;
      entry       <= entries_q[seq][k];
      entry_last  <= (k == int'(ENTRIES) - 1);
      @(posedge clk);
    end
    entry_valid <= 1'b0;
    entry_last  <= 1'b0;
  endtask

  // SPECTRUM DUMP
  // A dump of whole beats only, started in the clock the task is called.
  logic dump_start;
  logic dump_valid;
  logic [PCODE_W-1:0] dump_code;
  logic dump_last;
  logic [SEQ_W-1:0] dump_seq;

  assign dump.start = dump_start;
  assign dump.request = dump_start;
  assign dump.seq = dump_seq;
  assign dump.dwell_id = records_q[dump_seq].dwell_id;
  assign dump.valid = dump_valid;
  assign dump.code = dump_code;
  assign dump.last = dump_last;

  function automatic logic [PCODE_W-1:0] code_of(input int seq, input int index);
    return 32'(seq) * 32'h9E37_79B1 ^ 32'(index) * 32'h85EB_CA77;
  endfunction

  task automatic dump_stream(input int seq, input int codes);
    dump_codes_q[seq] = codes;
    dump_start <= 1'b1;
    dump_seq   <= SEQ_W'(seq);
    @(posedge clk);
    dump_start <= 1'b0;
    repeat (3) @(posedge clk);
    for (int index = 0; index < codes; index++) begin
      dump_valid <= 1'b1;
      dump_code  <= code_of(seq, index);
      dump_last  <= (index == codes - 1);
      @(posedge clk);
    end
    dump_valid <= 1'b0;
    dump_last  <= 1'b0;
  endtask

  // REGISTER HISTORY
  logic [3:0][SEQ_W-1:0] tail_history;
  logic [3:0] enable_history;
  logic [3:0][SEQ_W-1:0] issue_history;
  bit asked_before;
  logic [SEQ_W-1:0] asked_seq;
  int open_export;  // accepted export without its last response, or -1
  logic [31:0] last_final;

  // BUS MONITOR
  // The acceptance rule of the specification is applied at every take, from
  // the tail, enable and issue pointer two clocks before it and the clock of
  // the last response of the previous accepted export.
  typedef struct {
    area_e                 area;
    int                    seq;
    logic [AXI_ADDR_W-1:0] addr;
  } burst_t;
  burst_t bursts_q[$];
  int issue_count;
  int export_open_bursts;
  int export_open_max;

  function automatic bit in_area(input logic [AXI_ADDR_W-1:0] addr,
                                 input logic [AXI_ADDR_W-1:0] base, input logic [31:0] stride);
    return (addr - base) < (AXI_ADDR_W'(1) << ring_log2) * AXI_ADDR_W'(stride);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_q.delete();
      issue_count = 0;
      retire_count = 0;
      export_open_bursts = 0;
      export_open_max = 0;
      errors_seen = 0;
      errors_expected = 0;
      open_export = -1;
      last_final = '0;
      asked_before = 1'b0;
      skips_expected = 0;
      skips_seen = 0;
    end else begin
      if (take) begin
        logic [SEQ_W-1:0] size;
        bit expected;
        int seq;
        seq = int'(asked_seq);
        size = SEQ_W'(1) << ring_log2;
        expected = asked_before && enable_history[1]
                && (asked_seq - tail_history[1]) < size
                && (issue_history[1] - tail_history[1]) <= size
                && open_export < 0 && cycle - last_final >= 3;
        if (asked_before) begin
          take_cycle_q[seq] = cycle;
          export_taken_q[seq] = 1'b1;
          export_expected_q[seq] = expected;
          if (expected) begin
            open_export = seq;
          end else begin
            skips_expected++;
          end
        end
      end
      if (stat.export_skip) begin
        skips_seen++;
      end
      asked_before = ahead && ahead_request;
      asked_seq = ahead_seq;
      tail_history = {tail_history[2:0], tail};
      enable_history = {enable_history[2:0], ring_enable};
      issue_history = {issue_history[2:0], stat.ring_issue};
      if (stat.bus_error) begin
        errors_seen++;
      end
      if (axi.awvalid && axi.awready) begin
        burst_t burst;
        burst.addr = axi.awaddr;
        if (in_area(axi.awaddr, EXPORT_BASE, EXPORT_STRIDE)) begin
          int seq;
          seq = open_export;
          burst.area = AREA_EXPORT;
          if (seq < 0) begin
            fail($sformatf("export burst at %h with no export accepted", axi.awaddr));
            seq = 0;
          end else if (axi.awaddr != export_slot(seq) + AXI_ADDR_W'(256 * export_aw_q[seq])) begin
            fail($sformatf(
                 "export %0d burst %0d at %h, expected %h",
                 seq,
                 export_aw_q[seq],
                 axi.awaddr,
                 export_slot(
                     seq
                 ) + AXI_ADDR_W'(256 * export_aw_q[seq])
                 ));
          end
          if (int'(axi.awlen) + 1 != ((export_aw_q[seq] == BURSTS - 1)
              ? int'(EXPORT_BEATS) - 16 * (BURSTS - 1) : 16)) begin
            fail($sformatf("export %0d burst %0d of %0d beats", seq, export_aw_q[seq], axi.awlen + 1
                 ));
          end
          burst.seq = seq;
          export_aw_q[seq]++;
          export_open_bursts++;
          if (export_open_bursts > export_open_max) begin
            export_open_max = export_open_bursts;
          end
        end else if (in_area(axi.awaddr, DUMP_BASE, DUMP_STRIDE)) begin
          int seq;
          seq = int'(dump_seq);
          burst.area = AREA_DUMP;
          burst.seq = seq;
          if (axi.awaddr != dump_slot(seq) + AXI_ADDR_W'(16 * dump_aw_beats_q[seq])) begin
            fail($sformatf("dump %0d burst at %h", seq, axi.awaddr));
          end
          dump_aw_beats_q[seq] += int'(axi.awlen) + 1;
          dump_b_open_q[seq]++;
        end else begin
          int seq;
          seq = issue_count;
          burst.area = AREA_RING;
          burst.seq = seq;
          if (axi.awaddr != RING_BASE + AXI_ADDR_W'(ring_index(seq)) * RECORD_BYTES) begin
            fail($sformatf("record %0d at %h", seq, axi.awaddr));
          end
          if (export_expected_q[seq] && export_b_q[seq] != int'(BURSTS)) begin
            fail($sformatf("record %0d issued before the last response of its export", seq));
          end
          if (dump_b_open_q[seq] != 0) begin
            fail($sformatf("record %0d issued before the last response of its dump", seq));
          end
          record_issued_q[seq] = 1'b1;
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
            errors_expected++;
          end
          case (burst.area)
            AREA_EXPORT: begin
              export_open_bursts--;
              export_b_q[burst.seq]++;
              if (axi.bresp[1]) begin
                export_error_q[burst.seq] = 1'b1;
              end
              if (export_b_q[burst.seq] == int'(BURSTS)) begin
                export_final_q[burst.seq] = cycle;
                last_final = cycle;
                open_export = -1;
              end
            end
            AREA_DUMP: begin
              dump_b_open_q[burst.seq]--;
              dump_final_q[burst.seq] = cycle;
            end
            default: begin
              if (burst.seq != retire_count) begin
                fail("record responses out of order");
              end
              retire_count++;
            end
          endcase
        end
      end
      if (export_open_bursts > 2) begin
        fail("more than two export bursts outstanding");
      end
    end
  end

  // RECORD AND SLOT CHECKS
  // Each retired record is read back from memory and its export slot and
  // dump slot compared with the stimulus.
  bit auto_tail;

  task automatic check_record(input int seq);
    logic [AXI_DATA_W-1:0] head;
    logic [FLAG_W-1:0] expected_flags;
    int dump_beats;
    head = harness.ring_word(ring_index(seq), 0);
    expected_flags = records_q[seq].flags;
    if (export_asked_q[seq] && export_taken_q[seq]) begin
      expected_flags[FLAG_EXPORT_SKIP]  = !export_expected_q[seq];
      expected_flags[FLAG_EXPORT_ERROR] = export_error_q[seq];
    end
    dump_beats = overrun_q[seq] ? 0 : (dump_codes_q[seq] + 3) / 4;
    if (head[31:0] !== SEQ_W'(seq) || head[47:32] !== records_q[seq].dwell_id
        || head[63:48] !== expected_flags || head[127:112] !== DUMP_BEATS_W'(dump_beats)) begin
      fail($sformatf(
           "record %0d beat 0 %h: flags %h expected %h, dump beats %0d expected %0d",
           seq,
           head,
           head[63:48],
           expected_flags,
           head[127:112],
           dump_beats
           ));
    end
    if (export_expected_q[seq]) begin
      if (export_aw_q[seq] != int'(BURSTS)) begin
        fail($sformatf("export %0d written in %0d bursts", seq, export_aw_q[seq]));
      end
      for (int beat = 0; beat < int'(EXPORT_BEATS); beat++) begin
        logic [AXI_DATA_W-1:0] seen;
        seen = harness.read_word(export_slot(seq), beat);
        if (seen !== export_word(seq, beat)) begin
          fail($sformatf(
               "export %0d beat %0d is %h, expected %h", seq, beat, seen, export_word(seq, beat)));
          break;
        end
      end
    end else if (export_aw_q[seq] != 0) begin
      fail($sformatf("export %0d written although not accepted", seq));
    end
    for (int beat = 0; beat < (dump_codes_q[seq] + 3) / 4; beat++) begin
      logic [AXI_DATA_W-1:0] expected;
      expected = '0;
      for (int lane = 0; lane < 4; lane++) begin
        if (4 * beat + lane < dump_codes_q[seq]) begin
          expected[32*lane+:32] = code_of(seq, 4 * beat + lane);
        end
      end
      if (harness.read_word(dump_slot(seq), beat) !== expected) begin
        fail($sformatf("dump %0d beat %0d differs", seq, beat));
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      checked_count = 0;
    end else if (checked_count < retire_count) begin
      check_record(checked_count);
      checked_count++;
      if (auto_tail) begin
        tail <= SEQ_W'(checked_count);
      end
    end
  end

  task automatic wait_checked(input int count);
    int start;
    start = int'(cycle);
    while (checked_count < count && int'(cycle) - start < 200000) begin
      @(posedge clk);
    end
    if (checked_count < count) begin
      fail($sformatf(
           "time-out: %0d of %0d records checked, %0d issued", checked_count, count, issue_count));
    end
  endtask

  // Returns in the middle of the clock after the last response, so that a
  // stream started there has its ahead in that clock.
  task automatic wait_final(input int seq);
    int start;
    start = int'(cycle);
    do begin
      @(negedge clk);
    end while (export_b_q[seq] != int'(BURSTS) && int'(cycle) - start < 100000);
    if (export_b_q[seq] != int'(BURSTS)) begin
      fail($sformatf("time-out: export %0d has %0d of %0d responses", seq, export_b_q[seq], BURSTS
           ));
    end
  endtask

  task automatic expect_outcome(input int seq, input bit accepted);
    if (!export_taken_q[seq] || export_expected_q[seq] != accepted) begin
      fail($sformatf(
           "case did not reach its outcome: export %0d %s", seq, accepted ? "refused" : "accepted"
           ));
    end
  endtask

  // CASES
  int seq_a;
  int seq_b;
  int seq_c;
  int seq_d;
  int middle;

  task automatic case_alone();
    reserve(seq_a, 1'b1);
    reserve(seq_b);
    stream(seq_a, 1'b1, -1, '0);
    expect_outcome(seq_a, 1'b1);
    complete_result(seq_a);
    wait_final(seq_a);
    repeat (4) @(posedge clk);
    stream(seq_b, 1'b1, -1, '0);
    expect_outcome(seq_b, 1'b1);
    complete_result(seq_b);
    wait_checked(2);
  endtask

  task automatic case_dump();
    reserve(seq_a);
    fork
      dump_stream(seq_a, 4 * 70 + 3);
      begin
        repeat (5) @(posedge clk);
        stream(seq_a, 1'b1, -1, '0);
      end
    join
    expect_outcome(seq_a, 1'b1);
    complete_result(seq_a);
    wait_checked(1);
  endtask

  // The ring holds two records. Two unread records make the third dwell's
  // slot busy, and a tail beyond RING_ISSUE refuses the fifth although its
  // own slot looks free.
  int seq_e;

  task automatic case_ring_full();
    auto_tail = 1'b0;
    reserve(seq_a, 1'b1);
    reserve(seq_b);
    complete_result(seq_a);
    complete_result(seq_b);
    wait_checked(2);
    reserve(seq_c);
    stream(seq_c, 1'b1, -1, '0);
    expect_outcome(seq_c, 1'b0);
    complete_overrun(seq_c);
    tail <= SEQ_W'(2);
    wait_checked(3);
    reserve(seq_d, 1'b1);
    reserve(seq_e);
    tail <= SEQ_W'(seq_e);
    repeat (3) @(posedge clk);
    stream(seq_e, 1'b1, -1, '0);
    expect_outcome(seq_e, 1'b0);
    tail <= SEQ_W'(seq_d);
    complete_result(seq_d);
    complete_result(seq_e);
    wait_checked(5);
  endtask

  // The first export cannot drain, so the second finds the buffer busy.
  task automatic case_busy();
    reserve(seq_a, 1'b1);
    reserve(seq_b);
    stall <= 1'b1;
    stream(seq_a, 1'b1, -1, '0);
    repeat (50) @(posedge clk);
    stream(seq_b, 1'b1, -1, '0);
    expect_outcome(seq_a, 1'b1);
    expect_outcome(seq_b, 1'b0);
    repeat (100) @(posedge clk);
    stall <= 1'b0;
    complete_result(seq_a);
    complete_result(seq_b);
    wait_checked(2);
  endtask

  // A take two clocks after the last response is refused, three clocks after
  // it is accepted.
  task automatic case_busy_edge();
    reserve(seq_a, 1'b1);
    reserve(seq_b, 1'b1);
    reserve(seq_c, 1'b1);
    reserve(seq_d);
    stream(seq_a, 1'b1, -1, '0);
    wait_final(seq_a);
    stream(seq_b, 1'b1, -1, '0);
    expect_outcome(seq_b, 1'b0);
    @(posedge clk);
    stream(seq_c, 1'b1, -1, '0);
    expect_outcome(seq_c, 1'b1);
    wait_final(seq_c);
    @(posedge clk);
    stream(seq_d, 1'b1, -1, '0);
    expect_outcome(seq_d, 1'b1);
    if (take_cycle_q[seq_b] - export_final_q[seq_a] != 2
        || take_cycle_q[seq_d] - export_final_q[seq_c] != 3) begin
      fail($sformatf(
           "takes %0d and %0d clocks after the last response, expected 2 and 3",
           take_cycle_q[seq_b] - export_final_q[seq_a],
           take_cycle_q[seq_d] - export_final_q[seq_c]
           ));
    end
    complete_result(seq_a);
    complete_result(seq_b);
    complete_overrun(seq_c);
    complete_result(seq_d);
    wait_checked(4);
  endtask

  // SLVERR on a middle burst of a result's export and of a stage B overrun's
  task automatic case_error();
    middle = BURSTS / 2;
    reserve(seq_a, 1'b1);
    reserve(seq_b);
    error_at   <= 1'b1;
    error_addr <= export_slot(seq_a) + AXI_ADDR_W'(256 * middle);
    stream(seq_a, 1'b1, -1, '0);
    complete_result(seq_a);
    wait_final(seq_a);
    repeat (4) @(posedge clk);
    error_addr <= export_slot(seq_b) + AXI_ADDR_W'(256 * middle);
    stream(seq_b, 1'b1, -1, '0);
    complete_overrun(seq_b);
    wait_checked(2);
    error_at <= 1'b0;
    if (!export_error_q[seq_a] || !export_error_q[seq_b]) begin
      fail("error case did not reach its error responses");
    end
  endtask

  // The tail that frees the slot shows in the clock of the take, in the
  // clock before it and two clocks before it. Only the last is seen.
  task automatic case_tail_edge();
    auto_tail = 1'b0;
    for (int lead = 0; lead < 3; lead++) begin
      int first;
      reserve(first, 1'b1);
      reserve(seq_b);
      complete_result(first);
      complete_result(seq_b);
      wait_checked(seq_b + 1);
      reserve(seq_c);
      stream(seq_c, 1'b1, lead, SEQ_W'(first + 1));
      expect_outcome(seq_c, lead == 2);
      tail <= SEQ_W'(seq_c);
      complete_result(seq_c);
      wait_checked(seq_c + 1);
      tail <= SEQ_W'(seq_c + 1);
      repeat (4) @(posedge clk);
    end
  endtask

  // A take without a request and an announced dwell that is not taken
  task automatic case_not_asked();
    reserve(seq_a);
    stream(seq_a, 1'b0, -1, '0);
    @(posedge clk);
    ahead         <= 1'b1;
    ahead_seq     <= SEQ_W'(seq_a + 1);
    ahead_request <= 1'b1;
    @(posedge clk);
    ahead <= 1'b0;
    repeat (10) @(posedge clk);
    complete_result(seq_a);
    wait_checked(1);
  endtask

  initial begin
    test_case = "alone";
    aw_ready_pct = 70;
    w_ready_pct = 80;
    b_delay_max = 8;
    failures = 0;
    void'($value$plusargs("case=%s", test_case));
    void'($value$plusargs("aw_ready_pct=%d", aw_ready_pct));
    void'($value$plusargs("w_ready_pct=%d", w_ready_pct));
    void'($value$plusargs("b_delay_max=%d", b_delay_max));
    rst_n = 1'b0;
    alloc = 1'b0;
    result_valid = 1'b0;
    overrun_valid = 1'b0;
    ahead = 1'b0;
    ahead_seq = '0;
    ahead_request = 1'b0;
    take = 1'b0;
    header_valid = 1'b0;
    header = '0;
    entry_valid = 1'b0;
    entry = '0;
    entry_last = 1'b0;
    dump_start = 1'b0;
    dump_valid = 1'b0;
    dump_code = '0;
    dump_last = 1'b0;
    dump_seq = '0;
    stall = 1'b0;
    error_at = 1'b0;
    error_addr = '0;
    ring_enable = 1'b1;
    tail = '0;
    auto_tail = 1'b1;
    ring_log2 = (test_case == "ring_full" || test_case == "tail_edge") ? 1 : 4;
    alloc_count = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    case (test_case)
      "alone": case_alone();
      "dump": case_dump();
      "ring_full": case_ring_full();
      "busy": case_busy();
      "busy_edge": case_busy_edge();
      "error": case_error();
      "tail_edge": case_tail_edge();
      "not_asked": case_not_asked();
      default: fail($sformatf("unknown case %s", test_case));
    endcase

    repeat (50) @(posedge clk);
    if (skips_seen != skips_expected) begin
      fail($sformatf("%0d export skip pulses, expected %0d", skips_seen, skips_expected));
    end
    if (errors_seen != errors_expected) begin
      fail($sformatf("%0d bus error reports, expected %0d", errors_seen, errors_expected));
    end
    if (issue_count != alloc_count || checked_count != alloc_count) begin
      fail($sformatf(
           "%0d records issued and %0d checked of %0d", issue_count, checked_count, alloc_count));
    end
    $display("case %s: %0d dwells, %0d skips, %0d bus errors, up to %0d export bursts open",
             test_case, alloc_count, skips_seen, errors_seen, export_open_max);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
