// Bit-exact testbench of the Jacobi rotator and vectoring unit against a model of their iterations.
module tb_fg_jacobi_cordic
  import fg_pkg::*;
#(
  parameter int unsigned UNITS = 8,
  parameter string ROT_CASES = "rot_u8.txt",
  parameter string VECT_CASES = "vect_cases.txt"
) ();

  localparam int unsigned ITER = 28;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned UNIT_W = (UNITS > 1) ? $clog2(UNITS) : 1;
  localparam int unsigned BATCH_MAX = 1 << TAG_W;
  localparam int unsigned DRAIN = ITER + 8;
  localparam logic signed [JAC_W-1:0] MAX_WORD = {1'b0, {(JAC_W - 1) {1'b1}}};
  localparam logic signed [JAC_W-1:0] MIN_WORD = {1'b1, {(JAC_W - 1) {1'b0}}};

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ROTATOR
  logic rot_valid;
  logic [TAG_W-1:0] rot_tag;
  logic [UNIT_W-1:0] rot_unit;
  logic signed [JAC_W-1:0] rot_x;
  logic signed [JAC_W-1:0] rot_y;
  logic [UNITS-1:0][ITER-1:0] sigma;
  logic [UNITS-1:0] bypass;
  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  logic signed [JAC_W-1:0] out_x;
  logic signed [JAC_W-1:0] out_y;

  fg_jacobi_rot #(
      .UNITS(UNITS),
      .ITER (ITER),
      .TAG_W(TAG_W)
  ) u_rot (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (rot_valid),
      .tag_i   (rot_tag),
      .unit_i  (rot_unit),
      .x_i     (rot_x),
      .y_i     (rot_y),
      .sigma_i (sigma),
      .bypass_i(bypass),
      .valid_o (out_valid),
      .tag_o   (out_tag),
      .x_o     (out_x),
      .y_o     (out_y)
  );

  // VECTORING UNIT
  logic signed [JAC_W-1:0] a_pp;
  logic signed [JAC_W-1:0] a_pq;
  logic signed [JAC_W-1:0] a_qq;
  logic vect_begin;
  logic vect_angle;
  logic [ITER-1:0] vect_sigma;
  logic vect_bypass;

  fg_jacobi_vect #(
      .ITER_V(ITER),
      .ITER_R(ITER)
  ) u_vect (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .a_pp_i  (a_pp),
      .a_pq_i  (a_pq),
      .a_qq_i  (a_qq),
      .begin_i (vect_begin),
      .angle_i (vect_angle),
      .sigma_o (vect_sigma),
      .bypass_o(vect_bypass)
  );

  // EXPECTED ROTATOR RESULTS BY TAG
  logic signed [JAC_W-1:0] want_x[BATCH_MAX];
  logic signed [JAC_W-1:0] want_y[BATCH_MAX];
  int want_x_in[BATCH_MAX];
  int want_y_in[BATCH_MAX];
  int want_unit[BATCH_MAX];
  bit pending[BATCH_MAX];
  int received;
  int failures;
  int pairs;
  int saturated;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (!pending[out_tag]) begin
        $display("rotator: result with tag %0d, none outstanding", out_tag);
        failures++;
      end else if (out_x !== want_x[out_tag] || out_y !== want_y[out_tag]) begin
        $display("rotator: unit %0d (%0d, %0d) gave (%0d, %0d), model (%0d, %0d)",
                 want_unit[out_tag], want_x_in[out_tag], want_y_in[out_tag], out_x, out_y,
                 want_x[out_tag], want_y[out_tag]);
        failures++;
      end
      if (out_x == MAX_WORD || out_x == MIN_WORD || out_y == MAX_WORD || out_y == MIN_WORD) begin
        saturated++;
      end
      pending[out_tag] = 1'b0;
      received++;
    end
  end

  // ROTATOR CASES
  // The direction bits and bypass flags hold still for a batch and change only
  // once the batch has left the pipeline, as in a step of the Jacobi unit.
  task automatic run_rotator(input string path);
    int fd;
    int code;
    int batches;
    int count;
    int mask;
    int table_bits;
    int unit;
    int x;
    int y;
    int xo;
    int yo;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      failures++;
      return;
    end
    code = $fscanf(fd, "%d", batches);
    for (int b = 0; b < batches; b++) begin
      code = $fscanf(fd, "%d %d", count, mask);
      bypass = UNITS'(mask);
      for (int u = 0; u < UNITS; u++) begin
        code = $fscanf(fd, "%d", table_bits);
        sigma[u] = ITER'(table_bits);
      end
      received = 0;
      for (int k = 0; k < count; k++) begin
        code = $fscanf(fd, "%d %d %d %d %d", unit, x, y, xo, yo);
        if (code != 5) begin
          $display("%s: batch %0d, pair %0d unreadable", path, b, k);
          failures++;
          $fclose(fd);
          return;
        end
        want_x[k] = xo;
        want_y[k] = yo;
        want_x_in[k] = x;
        want_y_in[k] = y;
        want_unit[k] = unit;
        pending[k] = 1'b1;
        rot_valid = 1'b1;
        rot_tag = TAG_W'(k);
        rot_unit = UNIT_W'(unit);
        rot_x = x;
        rot_y = y;
        @(negedge clk);
      end
      rot_valid = 1'b0;
      repeat (DRAIN) @(negedge clk);
      if (received != count) begin
        $display("rotator: batch %0d returned %0d of %0d pairs", b, received, count);
        failures++;
      end
      pairs += count;
    end
    $fclose(fd);
  endtask

  // VECTORING CASES
  // The block is read in clock 0, vectoring starts in clock 2 and the angle is
  // taken ITER + 1 clocks later, as in the step schedule.
  task automatic run_vectoring(input string path);
    int fd;
    int code;
    int cases;
    int pp;
    int pq;
    int qq;
    int want_sigma;
    int want_bypass;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      failures++;
      return;
    end
    code = $fscanf(fd, "%d", cases);
    for (int c = 0; c < cases; c++) begin
      code = $fscanf(fd, "%d %d %d %d %d", pp, pq, qq, want_sigma, want_bypass);
      if (code != 5) begin
        $display("%s: case %0d unreadable", path, c);
        failures++;
        break;
      end
      a_pp = pp;
      a_pq = pq;
      a_qq = qq;
      repeat (2) @(negedge clk);
      vect_begin = 1'b1;
      @(negedge clk);
      vect_begin = 1'b0;
      repeat (ITER) @(negedge clk);
      vect_angle = 1'b1;
      @(negedge clk);
      vect_angle = 1'b0;
      a_pp = $urandom;
      a_pq = $urandom;
      a_qq = $urandom;
      repeat (ITER + 1) @(negedge clk);
      if (vect_sigma !== ITER'(want_sigma) || vect_bypass !== want_bypass[0]) begin
        $display("vectoring: (%0d, %0d, %0d) gave bits %h bypass %b, model %h bypass %b", pp, pq,
                 qq, vect_sigma, vect_bypass, ITER'(want_sigma), want_bypass[0]);
        failures++;
      end
    end
    $fclose(fd);
    $display("vectoring: %0d cases", cases);
  endtask

  // RUN
  initial begin
    string work;

    rst_n = 1'b0;
    rot_valid = 1'b0;
    rot_tag = '0;
    rot_unit = '0;
    rot_x = '0;
    rot_y = '0;
    sigma = '0;
    bypass = '0;
    a_pp = '0;
    a_pq = '0;
    a_qq = '0;
    vect_begin = 1'b0;
    vect_angle = 1'b0;
    failures = 0;
    pairs = 0;
    saturated = 0;
    received = 0;
    for (int k = 0; k < BATCH_MAX; k++) pending[k] = 1'b0;

    if (!$value$plusargs("work=%s", work)) work = ".";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_rotator({work, "/", ROT_CASES});
    $display("rotator, %0d units: %0d pairs, %0d with a saturated output", UNITS, pairs,
             saturated);
    if (saturated == 0) begin
      $display("rotator: no output reached the saturation");
      failures++;
    end
    run_vectoring({work, "/", VECT_CASES});

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d check(s) failed", failures);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
