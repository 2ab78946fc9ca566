// Covariance unit testbench, driven from generated case files.
module tb_fg_cov
  import fg_pkg::*;
#(
  parameter int unsigned N    = 16,
  parameter int unsigned MACS = 34
);

  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned START_LATENCY = 11 + $clog2(N);  // last beat to mat.start
  localparam int unsigned TAKE_LATENCY = START_LATENCY - 3;  // last beat to the take
  localparam int unsigned HEADER_DELAY = 2;  // take to header_valid
  localparam int unsigned ENTRY_DELAY = 3;  // take to the first export entry
  localparam int unsigned BUSY_AFTER_START = ENTRIES + 30;
  localparam int unsigned FORCE_BUSY = START_LATENCY + 8;
  localparam int unsigned DRAIN_CLOCKS = 800;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CYCLE WATCHDOG
  // A hang is a failure. The limit is far above the longest case.
  longint unsigned watchdog_clocks;
  longint unsigned watchdog_limit;

  initial begin
    watchdog_clocks = 0;
    watchdog_limit  = 64'd40_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
  end

  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > watchdog_limit) begin
      $error("watchdog: no end after %0d clocks", watchdog_clocks);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // INTERFACES AND DUT
  fg_vec_if #(.N(N)) vec ();
  fg_ctx_if closed ();
  fg_mat_if #(.N(N)) mat ();
  fg_cmpl_if overrun ();
  fg_export_if cov_export ();

  fg_cov #(
    .N   (N),
    .MACS(MACS)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .vec    (vec),
    .closed (closed),
    .mat    (mat),
    .overrun(overrun),
    .cov_export(cov_export)
  );

  // STAGE A AND COMPLETION MODELS
  int busy_count;
  int force_until;
  int hold_until;
  int hold_cycle = -1;  // clock of the last hold line
  bit overrun_coin;

  assign mat.ready     = (busy_count == 0) && (cycle >= force_until);
  assign overrun.ready = (cycle >= hold_until) && overrun_coin;

  always @(posedge clk) begin
    overrun_coin <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      busy_count <= 0;
    end else if (mat.start) begin
      busy_count <= BUSY_AFTER_START;
    end else if (busy_count > 0) begin
      busy_count <= busy_count - 1;
    end
  end

  // EXPECTATIONS
  ctx_t    start_ctx_q  [$];
  int      start_exp_q  [$];
  int      start_zero_q [$];
  int      mant_q       [$];
  record_t overrun_q    [$];
  int      errors;
  int      starts;
  int      overruns;
  int      entries_seen;
  int      last_cycle;
  int      latency_seen;

  // export expectations, one per closed dwell and one per taken dwell
  typedef struct {
    logic [SEQ_W-1:0] seq;
    logic             request;
    bit               ready;
  } ahead_t;

  typedef struct {
    logic [SEQ_W-1:0]  seq;
    logic [ID_W-1:0]   dwell_id;
    logic [FLAG_W-1:0] flags;
    logic [EXP_W-1:0]  exponent;
    logic [LEN_W-1:0]  snapshots;
    logic [TIME_W-1:0] start_time;
    logic [TIME_W-1:0] end_time;
  } header_t;

  ahead_t           ahead_q      [$];
  header_t          header_q     [$];
  logic [ACC_W-1:0] acc_q        [$];
  int               aheads;
  int               takes;
  int               headers;
  int               exported;
  int               ahead_cycle;
  int               take_cycle;
  bit               take_due;
  int               entry_index;

  function automatic ctx_t random_ctx();
    logic [$bits(ctx_t)-1:0] bits;
    for (int i = 0; i < $bits(ctx_t); i++) begin
      bits[i] = 1'($urandom);
    end
    return ctx_t'(bits);
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("%0d: mismatch: %s", cycle, what);
    end
  endtask

  // EXPORT MONITOR
  // The tap is checked against the clocks of ahead and take, and its values
  // against the case file's own accumulators and the context driven here.
  task automatic check_export();
    header_t expect_header;
    if (take_due != cov_export.take) begin
      fail($sformatf("take %0b, expected %0b", cov_export.take, take_due));
    end
    take_due = 1'b0;

    if (cov_export.ahead) begin
      aheads++;
      ahead_cycle = cycle;
      if (cycle - last_cycle != TAKE_LATENCY - 1) begin
        fail($sformatf("ahead %0d clocks after the last beat", cycle - last_cycle));
      end
      if (ahead_q.size() == 0) begin
        fail("unexpected ahead");
      end else begin
        if (cov_export.ahead_seq !== ahead_q[0].seq) begin
          fail($sformatf("ahead seq %0d, expected %0d", cov_export.ahead_seq, ahead_q[0].seq));
        end
        if (cov_export.ahead_request !== ahead_q[0].request) fail("ahead request");
        take_due = ahead_q[0].ready;
        void'(ahead_q.pop_front());
      end
    end

    if (cov_export.take) begin
      takes++;
      take_cycle = cycle;
      if (cycle != ahead_cycle + 1) fail("take not one clock after ahead");
    end

    if (cov_export.header_valid) begin
      headers++;
      if (cycle != take_cycle + HEADER_DELAY) begin
        fail($sformatf("header %0d clocks after the take", cycle - take_cycle));
      end
      if (header_q.size() == 0) begin
        fail("unexpected export header");
      end else begin
        expect_header = header_q.pop_front();
        if (cov_export.seq !== expect_header.seq) fail("header seq");
        if (cov_export.dwell_id !== expect_header.dwell_id) fail("header dwell ID");
        if (cov_export.flags !== expect_header.flags) begin
          fail($sformatf("header flags %h, expected %h", cov_export.flags, expect_header.flags));
        end
        if (cov_export.exponent !== expect_header.exponent) begin
          fail($sformatf("header exponent %0d, expected %0d", cov_export.exponent,
                         expect_header.exponent));
        end
        if (cov_export.snapshots !== expect_header.snapshots) fail("header snapshots");
        if (cov_export.start_time !== expect_header.start_time) fail("header start time");
        if (cov_export.end_time !== expect_header.end_time) fail("header end time");
      end
      entry_index = 0;
    end

    if (cov_export.entry_valid) begin
      exported++;
      if (cycle != take_cycle + ENTRY_DELAY + entry_index) begin
        fail($sformatf("export entry %0d at %0d clocks after the take", entry_index,
                       cycle - take_cycle));
      end
      if (entry_index >= ENTRIES) begin
        fail("export entry beyond the triangle");
      end
      if (cov_export.entry_last !== (entry_index == ENTRIES - 1)) begin
        fail($sformatf("entry_last %0b at entry %0d", cov_export.entry_last, entry_index));
      end
      if (acc_q.size() == 0) begin
        fail("unexpected export entry");
      end else begin
        if (cov_export.entry !== acc_q[0]) begin
          fail($sformatf("export entry %0d = %0d, expected %0d", entry_index,
                         $signed(cov_export.entry), $signed(acc_q[0])));
        end
        void'(acc_q.pop_front());
      end
      entry_index++;
    end else begin
      if (cov_export.entry_last) fail("entry_last without an entry");
      if (entry_index > 0 && entry_index < ENTRIES) begin
        fail($sformatf("export stream broken after %0d entries", entry_index));
        entry_index = ENTRIES;
      end
    end
  endtask

  // MONITOR
  int row;
  int col;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        start_ctx_q.delete();
        start_exp_q.delete();
        start_zero_q.delete();
        mant_q.delete();
        overrun_q.delete();
        ahead_q.delete();
        header_q.delete();
        acc_q.delete();
        take_due    = 1'b0;
        entry_index = ENTRIES;
        row = 0;
        col = 0;
      end else begin
        check_export();
        if (vec.valid && vec.last) begin
          last_cycle = cycle;
        end

        if (mat.start) begin
          starts++;
          if (cycle != take_cycle + 3) begin
            fail($sformatf("mat.start %0d clocks after the take", cycle - take_cycle));
          end
          latency_seen = cycle - last_cycle;
          if (latency_seen != START_LATENCY) begin
            fail($sformatf("start latency %0d, expected %0d", latency_seen, START_LATENCY));
          end
          if (start_ctx_q.size() == 0) begin
            fail("unexpected mat.start");
          end else begin
            if (mat.ctx !== start_ctx_q[0]) fail("mat.ctx");
            if (mat.exponent !== EXP_W'(start_exp_q[0])) begin
              fail($sformatf("exponent %0d, expected %0d", mat.exponent, start_exp_q[0]));
            end
            if (mat.zero !== start_zero_q[0][0]) begin
              fail($sformatf("zero %0b, expected %0d", mat.zero, start_zero_q[0]));
            end
            void'(start_ctx_q.pop_front());
            void'(start_exp_q.pop_front());
            void'(start_zero_q.pop_front());
          end
          row = 0;
          col = 0;
        end

        if (mat.valid) begin
          entries_seen++;
          if (mant_q.size() == 0) begin
            fail("unexpected matrix entry");
          end else begin
            if (mat.row !== $clog2(N)'(row) || mat.col !== $clog2(N)'(col)) begin
              fail($sformatf("entry at (%0d,%0d), expected (%0d,%0d)", mat.row, mat.col, row, col));
            end
            if (mat.value !== MANT_W'(mant_q[0])) begin
              fail($sformatf(
                   "m(%0d,%0d) = %0d, expected %0d", row, col, $signed(mat.value), mant_q[0]));
            end
            void'(mant_q.pop_front());
          end
          if (col == N - 1) begin
            row = row + 1;
            col = row;
          end else begin
            col = col + 1;
          end
        end

        if (overrun.valid && overrun.ready) begin
          overruns++;
          if (overrun_q.size() == 0) begin
            fail("unexpected overrun completion");
          end else begin
            if (overrun.kind !== CMPL_OVERRUN) fail("overrun kind");
            if (overrun.record !== overrun_q[0]) begin
              fail($sformatf(
                   "overrun record seq %0d, expected %0d", overrun.record.seq, overrun_q[0].seq));
            end
            void'(overrun_q.pop_front());
          end
        end
      end
    end

  // DRIVER
  int   fd;
  int   kind;
  int   value;
  int   beat_count;
  int   dwell_length;
  bit   dwell_bank;
  ctx_t dwell_ctx;
  int   expected_starts;
  int   expected_overruns;
  bit   dwell_ready;

  task automatic read_int(output int result);
    if ($fscanf(fd, "%d", result) != 1) begin
      $fatal(1, "case file ends early");
    end
  endtask

  // Case files hold 32-bit integers, of which each field keeps its own width.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_header();
    int bank;
    int length;
    int seq;
    int dwell_id;
    int signal_floor;
    int flags;
    int ready;
    read_int(bank);
    read_int(length);
    read_int(seq);
    read_int(dwell_id);
    read_int(signal_floor);
    read_int(flags);
    read_int(ready);
    dwell_bank   = bank[0];
    dwell_length = length;
    dwell_ready  = ready[0];
    beat_count   = 0;
    dwell_ctx    = random_ctx();
    dwell_ctx.seq = SEQ_W'(seq);
    dwell_ctx.desc.dwell_id = ID_W'(dwell_id);
    dwell_ctx.desc.snapshots = LEN_W'(length);
    dwell_ctx.thresh.signal_floor = FLOOR_W'(signal_floor);
    dwell_ctx.flags = FLAG_W'(flags);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic read_expect_start();
    int exponent;
    int zero;
    header_t expect_header;
    read_int(exponent);
    read_int(zero);
    expect_header.seq        = dwell_ctx.seq;
    expect_header.dwell_id   = dwell_ctx.desc.dwell_id;
    expect_header.flags      = dwell_ctx.flags & FLAG_W'(16'h007C);
    expect_header.flags[FLAG_ZERO] = dwell_ctx.flags[FLAG_ZERO] | zero[0];
    expect_header.exponent   = EXP_W'(exponent);
    expect_header.snapshots  = dwell_ctx.desc.snapshots;
    expect_header.start_time = dwell_ctx.desc.start_time;
    expect_header.end_time   = dwell_ctx.end_time;
    header_q.push_back(expect_header);
    start_ctx_q.push_back(dwell_ctx);
    start_exp_q.push_back(exponent);
    start_zero_q.push_back(zero);
    for (int i = 0; i < ENTRIES; i++) begin
      read_int(value);
      mant_q.push_back(value);
    end
    expected_starts++;
  endtask

  task automatic read_accumulators();
    longint entry_value;
    for (int i = 0; i < ENTRIES; i++) begin
      if ($fscanf(fd, "%d", entry_value) != 1) begin
        $fatal(1, "case file ends early");
      end
      acc_q.push_back(ACC_W'(entry_value));
    end
  endtask

  // The beat strobes stay set after a beat and drop only ahead of a clock
  // without one, so back-to-back beats never put two writes on one strobe in a
  // time step.
  task automatic drop_strobes();
    vec.valid <= 1'b0;
    vec.first <= 1'b0;
    vec.last  <= 1'b0;
  endtask

  task automatic drive_beats();
    int repeat_count;
    int spacing;
    logic [N-1:0][Y_W-1:0] y;
    bit closing;
    read_int(repeat_count);
    read_int(spacing);
    for (int n = 0; n < N; n++) begin
      read_int(value);
      y[n] = Y_W'(value);
    end
    for (int r = 0; r < repeat_count; r++) begin
      closing = (beat_count == dwell_length - 1);
      for (int gap = 1; gap < spacing; gap++) begin
        drop_strobes();
        if (closing && gap == spacing - 2) begin
          closed.valid <= 1'b1;
          closed.ctx   <= dwell_ctx;
          if (!dwell_ready) begin
            force_until <= cycle + FORCE_BUSY;
          end
        end else begin
          closed.valid <= 1'b0;
        end
        @(posedge clk);
      end
      closed.valid <= 1'b0;
      vec.valid    <= 1'b1;
      vec.y        <= y;
      vec.first    <= (beat_count == 0);
      vec.last     <= closing;
      vec.bank     <= dwell_bank;
      if (closing) begin
        ahead_q.push_back('{seq: dwell_ctx.seq, request: dwell_ctx.desc.cov_export,
                            ready: dwell_ready});
      end
      beat_count++;
      @(posedge clk);
    end
  endtask

  initial begin
    string work;
    string case_name;
    string path;
    rst_n        = 1'b0;
    cycle        = 0;
    force_until  = 0;
    hold_until   = 0;
    vec.valid    = 1'b0;
    vec.first    = 1'b0;
    vec.last     = 1'b0;
    vec.bank     = 1'b0;
    vec.y        = '0;
    closed.valid = 1'b0;
    closed.ctx   = '0;
    if (!$value$plusargs("work=%s", work)) work = ".";
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    path = $sformatf("%s/%s_n%0d.txt", work, case_name, N);
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      read_int(kind);
      if (kind == 0) break;
      case (kind)
        1: read_header();
        2: drive_beats();
        3: read_expect_start();
        4: begin
          overrun_q.push_back(error_record(dwell_ctx, FLAG_W'(1) << FLAG_OVERRUN));
          expected_overruns++;
        end
        5: begin
          read_int(value);
          if (value > 0) begin
            drop_strobes();
            repeat (value) @(posedge clk);
          end
        end
        6: begin
          read_int(value);
          if (value <= 0) $fatal(1, "reset of %0d clocks", value);
          drop_strobes();
          rst_n <= 1'b0;
          repeat (value) @(posedge clk);
          rst_n <= 1'b1;
          expected_starts   = starts;
          expected_overruns = overruns;
          @(posedge clk);
        end
        7: begin
          read_int(value);
          if (hold_cycle == cycle) $fatal(1, "two holds in one clock");
          hold_cycle = cycle;
          hold_until <= cycle + value;
        end
        8: read_accumulators();
        default: $fatal(1, "bad line kind %0d", kind);
      endcase
    end
    $fclose(fd);

    drop_strobes();
    repeat (DRAIN_CLOCKS) @(posedge clk);
    if (start_ctx_q.size() != 0 || mant_q.size() != 0 || overrun_q.size() != 0) begin
      fail($sformatf(
           "left over: %0d starts, %0d entries, %0d overruns",
           start_ctx_q.size(),
           mant_q.size(),
           overrun_q.size()
           ));
    end
    if (ahead_q.size() != 0 || header_q.size() != 0 || acc_q.size() != 0) begin
      fail($sformatf(
           "left over: %0d aheads, %0d export headers, %0d export entries",
           ahead_q.size(),
           header_q.size(),
           acc_q.size()
           ));
    end
    if (takes != starts || headers != starts || exported != starts * ENTRIES) begin
      fail($sformatf(
           "%0d takes, %0d headers and %0d export entries for %0d starts",
           takes,
           headers,
           exported,
           starts
           ));
    end
    if (starts != expected_starts || overruns != expected_overruns) begin
      fail($sformatf(
           "%0d starts and %0d overruns, expected %0d and %0d",
           starts,
           overruns,
           expected_starts,
           expected_overruns
           ));
    end
    $display("case %s, N = %0d: %0d matrices (%0d entries), %0d overruns, start latency %0d",
             case_name, N, starts, entries_seen, overruns, START_LATENCY);
    $display("export: %0d aheads, %0d takes, %0d headers, %0d entries, take latency %0d",
             aheads, takes, headers, exported, TAKE_LATENCY);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
