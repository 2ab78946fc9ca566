// Ranking unit testbench, driven from generated case files.
module tb_fg_rank
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
);

  localparam int unsigned K = N / 2;
  localparam int unsigned RANK_LATENCY = 72 * K + 78;  // done to sub.start
  localparam int unsigned STAGE_B_CLOCKS = 300;
  localparam int unsigned DRAIN_CLOCKS = 400;
  localparam real RECIP_TOLERANCE = 2.0 ** -28;
  localparam longint DET_SMALL = longint'(1) << (2 * G_FRAC - RECIP_W);  // recip saturates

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
  fg_eig_if #(.N(N)) eigen ();
  fg_sub_if #(.N(N)) sub ();
  fg_cmpl_if overrun ();

  fg_rank #(
    .N    (N),
    .M_MAX(M_MAX)
  ) dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .eigen  (eigen),
    .sub    (sub),
    .overrun(overrun)
  );

  // JACOBI MODEL
  logic [N-1:0][     N-1:0][EVEC_W-1:0] vectors;  // [eigenvalue][component]
  logic [N-1:0][EVEC_W-1:0]             read_stage;
  int                                   releases;

  always @(posedge clk) begin
    if (eigen.rd_en) begin
      read_stage <= vectors[eigen.rd_col];
    end
    eigen.rd_data <= read_stage;
  end

  // STAGE B AND COMPLETION MODELS
  int busy_count;
  int force_until;
  int hold_until;
  bit overrun_coin;

  assign sub.busy      = (busy_count != 0) || (cycle < force_until);
  assign overrun.ready = (cycle >= hold_until) && overrun_coin;

  always @(posedge clk) begin
    overrun_coin <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      busy_count <= 0;
    end else if (sub.start) begin
      busy_count <= STAGE_B_CLOCKS;
    end else if (busy_count > 0) begin
      busy_count <= busy_count - 1;
    end
  end

  // EXPECTATIONS
  typedef struct {
    ctx_t                                ctx;
    logic [EXP_W-1:0]                    exponent;
    int                                  sources_max;
    int                                  dim;
    int                                  noise_form;
    logic [N-1:0][EIG_W-1:0]             eig;
    logic [K-1:0][K-1:0][3:0][COL_W-1:0] col;
    logic [K-1:0][2:0][G_W-1:0]          gcoef;
    longint                              det;
    logic [RECIP_W-1:0]                  recip;
    logic [RECIP_SHIFT_W-1:0]            recip_shift;
  } bank_t;

  bank_t   bank_q            [$];
  record_t overrun_q         [$];
  int      errors;
  int      starts;
  int      overruns;
  int      expected_starts;
  int      expected_overruns;
  int      done_cycle;
  real     worst_recip;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("%0d: mismatch: %s", cycle, what);
    end
  endtask

  function automatic ctx_t random_ctx();
    logic [$bits(ctx_t)-1:0] bits;
    for (int i = 0; i < $bits(ctx_t); i++) begin
      bits[i] = 1'($urandom);
    end
    return ctx_t'(bits);
  endfunction

  task automatic check_bank(input bank_t want);
    real exact;
    real got;
    real error;
    if (sub.ctx !== want.ctx) fail("sub.ctx");
    if (sub.exponent !== want.exponent) fail("sub.exponent");
    if (sub.sources_max !== DIM_W'(want.sources_max)) begin
      fail($sformatf("sources_max %0d, expected %0d", sub.sources_max, want.sources_max));
    end
    if (sub.dim !== DIM_W'(want.dim)) fail($sformatf("dim %0d, expected %0d", sub.dim, want.dim));
    if (sub.noise_form !== want.noise_form[0]) fail("noise_form");
    for (int r = 0; r < N; r++) begin
      if (sub.eig[r] !== want.eig[r]) begin
        fail($sformatf(
             "eig rank %0d = %0d, expected %0d", r, $signed(sub.eig[r]), $signed(want.eig[r])));
      end
    end
    for (int j = 0; j < K; j++) begin
      for (int n = 0; n < K; n++) begin
        for (int p = 0; p < 4; p++) begin
          if (sub.col[j][n][p] !== want.col[j][n][p]) begin
            fail($sformatf(
                 "col[%0d][%0d][%0d] = %0d, expected %0d",
                 j,
                 n,
                 p,
                 $signed(
                   sub.col[j][n][p]
                 ),
                 $signed(
                   want.col[j][n][p]
                 )
                 ));
          end
        end
      end
      for (int t = 0; t < 3; t++) begin
        if (sub.gcoef[j][t] !== want.gcoef[j][t]) begin
          fail($sformatf(
               "gcoef[%0d][%0d] = %0d, expected %0d",
               j,
               t,
               $signed(
                 sub.gcoef[j][t]
               ),
               $signed(
                 want.gcoef[j][t]
               )
               ));
        end
      end
    end
    if (!sub.recip[RECIP_W-1]) fail("recip MSB clear");
    if (sub.recip !== want.recip || sub.recip_shift !== want.recip_shift) begin
      fail($sformatf(
           "recip %0d >> %0d, expected %0d >> %0d",
           sub.recip,
           sub.recip_shift,
           want.recip,
           want.recip_shift
           ));
    end
    exact = (2.0 ** (2 * G_FRAC)) / ((want.det <= DET_SMALL) ? real'(DET_SMALL) : real'(want.det));
    got   = real'(sub.recip) * (2.0 ** -real'(sub.recip_shift));
    error = (got > exact ? got - exact : exact - got) / exact;
    if (error > worst_recip) worst_recip = error;
    if (error >= RECIP_TOLERANCE) begin
      fail($sformatf("1/det G0 relative error %g", error));
    end
  endtask

  // MONITOR
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        bank_q.delete();
        overrun_q.delete();
      end else begin
        if (eigen.release_results) begin
          releases++;
          eigen.done <= 1'b0;
        end
        if (sub.start) begin
          starts++;
          if (cycle - done_cycle != RANK_LATENCY) begin
            fail($sformatf("latency %0d, expected %0d", cycle - done_cycle, RANK_LATENCY));
          end
          if (bank_q.size() == 0) begin
            fail("unexpected sub.start");
          end else begin
            check_bank(bank_q.pop_front());
          end
        end
        if (overrun.valid && overrun.ready) begin
          overruns++;
          if (overrun_q.size() == 0) begin
            fail("unexpected overrun completion");
          end else begin
            if (overrun.kind !== CMPL_OVERRUN) fail("overrun kind");
            if (overrun.record !== overrun_q[0]) fail("overrun record");
            void'(overrun_q.pop_front());
          end
        end
      end
    end

  // DRIVER
  int fd;
  int kind;
  int value;
  ctx_t dwell_ctx;
  logic [EXP_W-1:0] dwell_exponent;

  task automatic read_int(output int result);
    if ($fscanf(fd, "%d", result) != 1) begin
      $fatal(1, "case file ends early");
    end
  endtask

  task automatic read_expect();
    bank_t want;
    int    word;
    int    det_hi;
    int    det_lo;
    want.ctx = dwell_ctx;
    want.exponent = dwell_exponent;
    read_int(want.sources_max);
    read_int(want.dim);
    read_int(want.noise_form);
    read_int(word);
    want.ctx.flags = FLAG_W'(word);
    for (int r = 0; r < N; r++) begin
      read_int(word);
      want.eig[r] = EIG_W'(word);
    end
    for (int j = 0; j < K; j++) begin
      for (int n = 0; n < K; n++) begin
        for (int p = 0; p < 4; p++) begin
          read_int(word);
          want.col[j][n][p] = COL_W'(word);
        end
      end
    end
    for (int n = 0; n < K; n++) begin
      for (int t = 0; t < 3; t++) begin
        read_int(word);
        want.gcoef[n][t] = G_W'(word);
      end
    end
    read_int(det_hi);
    read_int(det_lo);
    want.det = {32'(det_hi), 32'(det_lo)};
    read_int(word);
    want.recip = RECIP_W'(word);
    read_int(word);
    want.recip_shift = RECIP_SHIFT_W'(word);
    bank_q.push_back(want);
    expected_starts++;
  endtask

  // Case files hold 32-bit integers, of which each field keeps its own width.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic run_dwell();
    int seq;
    int flags;
    int sources;
    int count_rule;
    int auto_thresh;
    int noise_floor;
    int zero;
    int exponent;
    int mode;
    int gap;
    read_int(seq);
    read_int(flags);
    read_int(sources);
    read_int(count_rule);
    read_int(auto_thresh);
    read_int(noise_floor);
    read_int(zero);
    read_int(exponent);
    read_int(mode);
    read_int(gap);
    dwell_ctx = random_ctx();
    dwell_ctx.seq = SEQ_W'(seq);
    dwell_ctx.flags = FLAG_W'(flags);
    dwell_ctx.desc.sources = SRC_W'(sources);
    dwell_ctx.thresh.count_rule = count_rule[0];
    dwell_ctx.thresh.auto_thresh = THRESH_W'(auto_thresh);
    dwell_ctx.thresh.noise_floor = FLOOR_W'(noise_floor);
    for (int n = 0; n < K; n++) begin
      read_int(value);
      dwell_ctx.alpha[n] = ANGLE_W'(value);
    end
    for (int i = 0; i < N; i++) begin
      read_int(value);
      eigen.eig[i] <= JAC_W'(value);
    end
    for (int i = 0; i < N; i++) begin
      for (int n = 0; n < N; n++) begin
        read_int(value);
        vectors[i][n] = EVEC_W'(value);
      end
    end
    dwell_exponent = EXP_W'(exponent);
    if (mode != 2) begin
      read_int(kind);
      if (kind == 3) begin
        read_expect();
      end else if (kind == 4) begin
        overrun_q.push_back(error_record(dwell_ctx, FLAG_W'(1) << FLAG_OVERRUN));
        expected_overruns++;
      end else begin
        $fatal(1, "dwell without an expectation");
      end
      repeat (gap) @(posedge clk);
    end
    eigen.ctx      <= dwell_ctx;
    eigen.exponent <= EXP_W'(exponent);
    eigen.zero     <= zero[0];
    eigen.done     <= 1'b1;
    @(posedge clk);
    done_cycle = cycle;
    if (mode == 1) begin
      force_until <= cycle + RANK_LATENCY + 2;
    end
    if (mode == 2) begin
      repeat (gap) @(posedge clk);
      rst_n      <= 1'b0;
      eigen.done <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      expected_starts   = starts;
      expected_overruns = overruns;
      @(posedge clk);
    end else begin
      repeat (RANK_LATENCY + 4) @(posedge clk);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    string work;
    string case_name;
    string path;
    real   worst_log;
    rst_n          = 1'b0;
    cycle          = 0;
    force_until    = 0;
    hold_until     = 0;
    worst_recip    = 0.0;
    eigen.done     = 1'b0;
    eigen.ctx      = '0;
    eigen.exponent = '0;
    eigen.zero     = 1'b0;
    eigen.eig      = '0;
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
        1: run_dwell();
        7: begin
          read_int(value);
          hold_until <= cycle + value;
        end
        default: $fatal(1, "bad line kind %0d", kind);
      endcase
    end
    $fclose(fd);

    repeat (DRAIN_CLOCKS) @(posedge clk);
    if (bank_q.size() != 0 || overrun_q.size() != 0) begin
      fail($sformatf("left over: %0d banks, %0d overruns", bank_q.size(), overrun_q.size()));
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
    worst_log = $ln(worst_recip + 1.0e-30) / $ln(2.0);
    $display("case %s, N = %0d: %0d banks, %0d overruns, %0d releases, latency %0d", case_name, N,
             starts, overruns, releases, RANK_LATENCY);
    $display("worst relative error of 1/det G0: 2^%0.1f", worst_log);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
