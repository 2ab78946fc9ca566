// Coupling correction testbench: random sets and beats against an integer model.

// The model keeps its own state in blocking variables at the clock edge, and
// only the signals that drive the unit use nonblocking assignments. Wide
// integers are cut to the port widths on purpose.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_fg_couple
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);

  localparam int unsigned ENTRIES = N * N;
  localparam int unsigned SPACING = 4;
  localparam longint ONE = longint'(1) <<< COEF_FRAC;
  localparam longint SAMPLE_MAX = 32767;
  localparam longint SAMPLE_MIN = -32768;

  typedef longint coef_set_t[N][N][2];  // [m][n][0] real, [1] imaginary

  typedef struct {
    int                         due;
    logic [N-1:0][SAMPLE_W-1:0] re;
    logic [N-1:0][SAMPLE_W-1:0] im;
    logic                       saturated;
  } result_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;
  int   failures;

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
    watchdog_limit  = 64'd4_000_000;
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

  // INTERFACES AND DUT
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) cal ();
  fg_couple_if port ();

  fg_couple #(
      .N(N)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .beat  (beat),
      .cal   (cal),
      .port  (port)
  );

  // The sequencer side of the calibration interface is not used here.
  assign cal.start_ready = 1'b0;
  assign cal.start_time  = '0;

  // REFERENCE MODEL
  // The correction of the specification on whole integers, x' = C x, with
  // rounding half up and sat16 of each part.
  coef_set_t pending;
  coef_set_t active;

  function automatic longint round_half_up(input longint value);
    return (value + (longint'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;
  endfunction

  function automatic logic out_of_range(input longint value);
    return value > SAMPLE_MAX || value < SAMPLE_MIN;
  endfunction

  function automatic logic [SAMPLE_W-1:0] sat16(input longint value);
    if (value > SAMPLE_MAX) return SAMPLE_W'(SAMPLE_MAX);
    if (value < SAMPLE_MIN) return SAMPLE_W'(SAMPLE_MIN);
    return SAMPLE_W'(value);
  endfunction

  function automatic longint to_signed(input logic [COEF_W-1:0] value);
    return longint'($signed(value));
  endfunction

  function automatic logic [COEF_W-1:0] to_field(input longint value);
    return COEF_W'(value);
  endfunction

  task automatic reset_model();
    for (int m = 0; m < N; m++) begin
      for (int n = 0; n < N; n++) begin
        pending[m][n][0] = (m == n) ? ONE : 0;
        pending[m][n][1] = 0;
      end
    end
    active = pending;
  endtask

  function automatic result_t correct(input logic [N-1:0][SAMPLE_W-1:0] re,
                                      input logic [N-1:0][SAMPLE_W-1:0] im, input logic saturated);
    result_t result;
    result.saturated = saturated;
    for (int m = 0; m < N; m++) begin
      longint real_sum = 0;
      longint imag_sum = 0;
      for (int n = 0; n < N; n++) begin
        longint x_re = longint'($signed(re[n]));
        longint x_im = longint'($signed(im[n]));
        real_sum += active[m][n][0] * x_re - active[m][n][1] * x_im;
        imag_sum += active[m][n][0] * x_im + active[m][n][1] * x_re;
      end
      result.re[m] = sat16(round_half_up(real_sum));
      result.im[m] = sat16(round_half_up(imag_sum));
      if (out_of_range(round_half_up(real_sum)) || out_of_range(round_half_up(imag_sum))) begin
        result.saturated = 1'b1;
      end
    end
    return result;
  endfunction

  // SCOREBOARD
  // Every check uses the values the unit samples at the same edge.
  result_t              expected        [$];
  logic                 load_seen;
  logic                 read_armed;
  int                   read_due;
  logic    [COEF_W-1:0] read_expect;
  logic    [COEF_W-1:0] read_next;
  int                   beats_checked;
  int                   reads_checked;
  int                   saturated_beats;
  int                   loads_seen;

  initial begin
    cycle = 0;
    failures = 0;
    beats_checked = 0;
    reads_checked = 0;
    saturated_beats = 0;
    loads_seen = 0;
    load_seen = 1'b0;
    read_armed = 1'b0;
    read_due = 0;
    read_expect = '0;
    read_next = '0;
    reset_model();
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_model();
      expected.delete();
      load_seen   = 1'b0;
      read_armed  = 1'b0;
      read_expect = '0;
    end else begin
      // Output of a beat
      if (cal.valid) begin
        if (expected.size() == 0) begin
          $error("cycle %0d: cal.valid with no beat in flight", cycle);
          failures++;
        end else begin
          result_t want;
          want = expected.pop_front();
          if (cycle != want.due) begin
            $error("cycle %0d: beat due in cycle %0d", cycle, want.due);
            failures++;
          end
          for (int m = 0; m < N; m++) begin
            if (cal.re[m] !== want.re[m] || cal.im[m] !== want.im[m]) begin
              $error("cycle %0d: channel %0d is (%0d, %0d), expected (%0d, %0d)", cycle, m,
                     $signed(cal.re[m]), $signed(cal.im[m]), $signed(want.re[m]), $signed(
                                                                                      want.im[m]));
              failures++;
            end
          end
          if (cal.saturated !== want.saturated) begin
            $error("cycle %0d: saturated %0b, expected %0b", cycle, cal.saturated, want.saturated);
            failures++;
          end
          beats_checked++;
          if (want.saturated) saturated_beats++;
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        $error("cycle %0d: beat due in cycle %0d did not leave", cycle, expected[0].due);
        failures++;
        void'(expected.pop_front());
      end

      // Load pulse
      if (port.loaded !== load_seen) begin
        $error("cycle %0d: loaded is %0b, expected %0b", cycle, port.loaded, load_seen);
        failures++;
      end

      // Read data, held until the next read answers
      if (read_armed && cycle >= read_due) begin
        if (cycle == read_due) begin
          read_expect = read_next;
          reads_checked++;
        end
        if (port.read_data !== read_expect) begin
          $error("cycle %0d: read data 0x%05x, expected 0x%05x", cycle, port.read_data,
                 read_expect);
          failures++;
        end
      end
      if (port.read) begin
        if (read_armed && cycle < read_due) begin
          read_expect = read_next;
        end
        read_next =
            to_field(pending[int'(port.read_index)/N][int'(port.read_index)%N][port.read_imag]);
        read_due = cycle + COUPLE_READ_LATENCY;
        read_armed = 1'b1;
      end

      // A beat, after a load in its own clock
      load_seen = beat.valid && beat.load;
      if (beat.valid) begin
        result_t next;
        if (beat.load) begin
          active = pending;
          loads_seen++;
        end
        next     = correct(beat.re, beat.im, beat.saturated);
        next.due = cycle + COUPLE_LATENCY;
        expected.push_back(next);
      end

      // Write of the pending set, merged by byte lanes
      if (port.write) begin
        logic [COEF_W-1:0] stored;
        int m;
        int n;
        m = int'(port.write_index) / N;
        n = int'(port.write_index) % N;
        stored = to_field(pending[m][n][port.write_imag]);
        for (int bit_index = 0; bit_index < COEF_W; bit_index++) begin
          if (port.write_strb[bit_index/8]) stored[bit_index] = port.write_data[bit_index];
        end
        pending[m][n][port.write_imag] = to_signed(stored);
      end
    end
  end

  // DRIVERS
  // The next clock's inputs are staged by the test and driven by step().
  logic                       next_valid;
  logic                       next_load;
  logic [N-1:0][SAMPLE_W-1:0] next_re;
  logic [N-1:0][SAMPLE_W-1:0] next_im;
  logic                       next_saturated;
  int                         last_beat;  // step of the last beat driven
  int                         steps;

  task automatic clear_beat_inputs();
    next_valid     = 1'b0;
    next_load      = 1'b0;
    next_saturated = 1'b0;
  endtask

  task automatic step();
    beat.valid     <= next_valid;
    beat.load      <= next_load;
    beat.re        <= next_re;
    beat.im        <= next_im;
    beat.saturated <= next_saturated;
    port.write     <= 1'b0;
    port.read      <= 1'b0;
    steps++;
    if (next_valid) last_beat = steps;
    clear_beat_inputs();
    @(posedge clk);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) step();
  endtask

  task automatic apply_reset(input int clocks);
    rst_n <= 1'b0;
    idle(clocks);
    rst_n <= 1'b1;
  endtask

  // Samples of full scale, or of a random smaller scale.
  function automatic logic [SAMPLE_W-1:0] random_sample(input int width);
    longint value = longint'($signed(SAMPLE_W'($urandom))) >>> (SAMPLE_W - width);
    return SAMPLE_W'(value);
  endfunction

  task automatic stage_beat(input logic load, input int width);
    while (steps + 1 - last_beat < SPACING) step();
    next_valid = 1'b1;
    next_load  = load;
    for (int n = 0; n < N; n++) begin
      next_re[n] = random_sample(width);
      next_im[n] = random_sample(width);
    end
    case ($urandom_range(
        0, 3
    ))
      0: begin
        next_re[$urandom_range(0, N-1)] = 16'h8000;
        next_im[$urandom_range(0, N-1)] = 16'h7fff;
      end
      default: ;
    endcase
    next_saturated = ($urandom_range(0, 7) == 0);
  endtask

  // One clock with an optional write and read beside the staged beat.
  task automatic step_with(input logic do_write, input int index, input logic imag,
                           input logic [COEF_W-1:0] data, input logic [2:0] strb,
                           input logic do_read, input int read_index, input logic read_imag);
    beat.valid     <= next_valid;
    beat.load      <= next_load;
    beat.re        <= next_re;
    beat.im        <= next_im;
    beat.saturated <= next_saturated;
    port.write     <= do_write;
    port.read      <= do_read;
    if (do_write) begin
      port.write_index <= COUPLE_INDEX_W'(index);
      port.write_imag  <= imag;
      port.write_data  <= data;
      port.write_strb  <= strb;
    end
    if (do_read) begin
      port.read_index <= COUPLE_INDEX_W'(read_index);
      port.read_imag  <= read_imag;
    end
    steps++;
    if (next_valid) last_beat = steps;
    clear_beat_inputs();
    @(posedge clk);
  endtask

  // Coefficients of full range, or of a random smaller width.
  function automatic logic [COEF_W-1:0] random_coef(input int width);
    longint value = longint'($signed(COEF_W'($urandom))) >>> (COEF_W - width);
    return COEF_W'(value);
  endfunction

  task automatic write_word(input int index, input logic imag, input logic [COEF_W-1:0] data,
                            input logic [2:0] strb);
    step_with(1'b1, index, imag, data, strb, 1'b0, 0, 1'b0);
  endtask

  task automatic write_set(input int width);
    for (int index = 0; index < ENTRIES; index++) begin
      for (int imag = 0; imag < 2; imag++) begin
        write_word(index, 1'(imag), random_coef(width), 3'b111);
      end
    end
  endtask

  task automatic read_all();
    for (int index = 0; index < ENTRIES; index++) begin
      for (int imag = 0; imag < 2; imag++) begin
        step_with(1'b0, 0, 1'b0, '0, '0, 1'b1, index, 1'(imag));
        idle($urandom_range(0, 2));
      end
    end
    idle(COUPLE_READ_LATENCY + 1);
  endtask

  // One clock of mixed traffic: a beat when the spacing allows and the coin
  // says so, and a write or a read, never a write in a load clock.
  task automatic traffic(input int clocks, input int beat_weight, input int load_weight,
                         input int write_weight, input int coef_width, input int sample_width);
    for (int t = 0; t < clocks; t++) begin
      logic do_write;
      logic do_read;
      logic load;
      do_write = 1'b0;
      do_read  = 1'b0;
      load     = 1'b0;
      if (steps + 1 - last_beat >= SPACING && $urandom_range(0, 99) < beat_weight) begin
        load = ($urandom_range(0, 99) < load_weight);
        stage_beat(load, sample_width);
      end
      if (!load && $urandom_range(0, 99) < write_weight) do_write = 1'b1;
      if ($urandom_range(0, 99) < 20) do_read = 1'b1;
      step_with(do_write, $urandom_range(0, ENTRIES - 1), 1'($urandom), random_coef(coef_width),
                3'($urandom), do_read, $urandom_range(0, ENTRIES - 1), 1'($urandom));
    end
  endtask

  task automatic drain();
    idle(COUPLE_LATENCY + SPACING);
  endtask

  // CASES
  // Beats at exactly four clocks, with loads on consecutive beats.
  task automatic case_spacing();
    for (int round = 0; round < 8; round++) begin
      write_set($urandom_range(12, COEF_W));
      for (int b = 0; b < 24; b++) begin
        logic load = (b % 6 == 0) || (round % 2 == 1 && b % 2 == 0) || (round == 3);
        stage_beat(load, $urandom_range(8, SAMPLE_W));
        step();
        // Change the pending set between loads in three of the four clocks.
        for (int t = 0; t < SPACING - 1; t++) begin
          if ($urandom_range(0, 1) == 0) begin
            write_word($urandom_range(0, ENTRIES - 1), 1'($urandom), random_coef(
                       $urandom_range(10, COEF_W)), 3'b111);
          end else begin
            step();
          end
        end
      end
    end
    drain();
  endtask

  task automatic case_random();
    for (int round = 0; round < 16; round++) begin
      int coef_width = (round % 3 == 0) ? COEF_W : $urandom_range(8, COEF_W);
      write_set(coef_width);
      stage_beat(1'b1, SAMPLE_W);
      step();
      traffic(1000, 30, 10, 20, coef_width, (round % 2 == 0) ? SAMPLE_W : $urandom_range(4, 16));
    end
    drain();
  endtask

  task automatic case_strobe();
    write_set(COEF_W);
    for (int t = 0; t < 6 * ENTRIES; t++) begin
      int   index = $urandom_range(0, ENTRIES - 1);
      logic imag = 1'($urandom);
      write_word(index, imag, random_coef(COEF_W), 3'($urandom));
      // A read and a write of one coefficient in one clock return the value
      // before the write.
      if ($urandom_range(0, 3) == 0) begin
        step_with(1'b1, index, imag, random_coef(COEF_W), 3'($urandom), 1'b1, index, imag);
      end else begin
        step_with(1'b0, 0, 1'b0, '0, '0, 1'b1, index, imag);
      end
      idle($urandom_range(0, 3));
    end
    read_all();
    stage_beat(1'b1, SAMPLE_W);
    step();
    traffic(200, 40, 20, 30, COEF_W, SAMPLE_W);
    drain();
  endtask

  // Each case puts one part of one output channel just inside or just
  // outside the 16-bit range after rounding, with every other result in range.
  task automatic case_saturation();
    for (int index = 0; index < ENTRIES; index++) begin
      write_word(index, 1'b0, '0, 3'b111);
      write_word(index, 1'b1, '0, 3'b111);
    end
    for (int trial = 0; trial < 32; trial++) begin
      int     m = $urandom_range(0, N - 1);
      int     a = $urandom_range(0, N - 1);
      int     b = (a + 1 + $urandom_range(0, N - 2)) % N;
      logic   imag_part = trial[0];
      logic   negative = trial[1];
      logic   outside = trial[2];
      longint extra;
      // Channel a carries full scale times 1.0 and channel b, at 1, the rest.
      if (negative) extra = outside ? -32769 : -32768;
      else extra = outside ? 32768 : 32767;
      write_word(N * m + a, imag_part, to_field(ONE), 3'b111);
      write_word(N * m + b, imag_part, to_field(extra), 3'b111);
      next_valid = 1'b1;
      next_load  = 1'b1;
      for (int n = 0; n < N; n++) begin
        next_re[n] = '0;
        next_im[n] = '0;
      end
      // The imaginary part takes ci re, so both channels feed it through re.
      next_re[a] = negative ? 16'h8000 : 16'h7fff;
      next_re[b] = 16'h0001;
      next_saturated = 1'b0;
      step();
      idle(SPACING - 1);
      stage_beat(1'b0, SAMPLE_W);
      next_saturated = trial[3];
      for (int n = 0; n < N; n++) begin
        next_re[n] = '0;
        next_im[n] = '0;
      end
      step();
      idle(SPACING + trial % 3);
      write_word(N * m + a, imag_part, '0, 3'b111);
      write_word(N * m + b, imag_part, '0, 3'b111);
    end
    drain();
  endtask

  // Reset in the middle of traffic drops the beats in flight and brings both
  // sets back to the identity.
  task automatic case_reset();
    for (int round = 0; round < 6; round++) begin
      write_set(COEF_W);
      stage_beat(1'b1, SAMPLE_W);
      step();
      traffic($urandom_range(5, 60), 60, 20, 20, COEF_W, SAMPLE_W);
      apply_reset($urandom_range(1, 3));
      traffic(80, 60, 0, 0, COEF_W, SAMPLE_W);
      if (round == 0) read_all();
      stage_beat(1'b1, SAMPLE_W);
      step();
      traffic(40, 60, 0, 0, COEF_W, SAMPLE_W);
    end
    drain();
  endtask

  // MAIN
  string test_case;

  initial begin
    rst_n = 1'b0;
    beat.valid = 1'b0;
    beat.load = 1'b0;
    beat.re = '0;
    beat.im = '0;
    beat.saturated = 1'b0;
    port.write = 1'b0;
    port.write_index = '0;
    port.write_imag = 1'b0;
    port.write_data = '0;
    port.write_strb = '0;
    port.read = 1'b0;
    port.read_index = '0;
    port.read_imag = 1'b0;
    next_re = '0;
    next_im = '0;
    steps = 0;
    last_beat = -SPACING;
    clear_beat_inputs();
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";

    idle(4);
    rst_n <= 1'b1;
    idle(2);

    // The reset set passes every beat unchanged.
    read_all();
    traffic(100, 50, 0, 0, COEF_W, SAMPLE_W);
    drain();

    case (test_case)
      "spacing": case_spacing();
      "random": case_random();
      "strobe": case_strobe();
      "saturation": case_saturation();
      "reset": case_reset();
      default: begin
        $error("unknown case %s", test_case);
        failures++;
      end
    endcase

    idle(4);
    if (expected.size() != 0) begin
      $error("%0d beats did not leave", expected.size());
      failures++;
    end
    $display("case %s: %0d beats checked, %0d saturated, %0d loads, %0d reads", test_case,
             beats_checked, saturated_beats, loads_seen, reads_checked);
    if (beats_checked == 0 || reads_checked == 0) begin
      $error("nothing was checked");
      failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failures", failures);
    end
    $finish;
  end

endmodule
