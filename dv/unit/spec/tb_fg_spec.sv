// Steering and spectrum pipeline against the float64 golden values.
module tb_fg_spec #(
    parameter int unsigned N       = 16,
    parameter int unsigned SPEC_II = 1
);
  import fg_pkg::*;

  localparam int unsigned K = N / 2;
  localparam int unsigned STEER_LATENCY = 32;
  localparam int unsigned SPEC_LATENCY = SPEC_II == 1 ? 31 : 35;
  localparam int unsigned MAX_POINTS = 1 << 16;
  localparam int unsigned TRIG_EXTRA = 8;  // extra fraction bits of the exact c and s
  localparam int TRIG_BOUND = 3 << (TRIG_EXTRA - 2);  // 0.75 LSB
  localparam int TRIG_LIMIT = ((1 << (VEC_W - 1)) - 1) << TRIG_EXTRA;
  localparam longint DEEP_CODE = longint'(150) << PCODE_FRAC_W;  // P = 2^-10
  localparam longint DEEPEST_CODE = longint'(100) << PCODE_FRAC_W;  // P = 2^-60
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RESET_CLOCKS = 3;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  fg_sub_if #(.N(N)) sub ();
  fg_point_if point ();
  fg_steer_if #(.N(N)) steer ();
  fg_pval_if pval ();
  fg_pencil_if pencil ();

  fg_steer #(
      .N(N)
  ) u_steer (
      .clk_i (clk),
      .rst_ni(rst_n),
      .sub   (sub),
      .point (point),
      .steer (steer)
  );

  fg_spec #(
      .N      (N),
      .SPEC_II(SPEC_II)
  ) u_spec (
      .clk_i (clk),
      .rst_ni(rst_n),
      .sub   (sub),
      .steer (steer),
      .pval  (pval),
      .pencil(pencil)
  );

  // EXPECTED VALUES
  int unsigned issued;
  int unsigned steer_seen;
  int unsigned pval_seen;
  int unsigned issue_cycle[MAX_POINTS];
  logic [ANGLE_W-1:0] exp_az[MAX_POINTS];
  logic [ANGLE_W-1:0] exp_el[MAX_POINTS];
  logic [META_W-1:0] exp_meta[MAX_POINTS];
  longint exp_code[MAX_POINTS];
  longint exp_low[MAX_POINTS];
  longint exp_high[MAX_POINTS];
  int exp_trig[MAX_POINTS][2*K];
  int unsigned errors;
  int trig_worst;
  real code_worst;  // distance from the reference as a share of the bound
  int unsigned deep_points;
  int unsigned deepest_points;
  int unsigned zero_points;
  int unsigned ordered_pairs;
  int unsigned axis_points;
  longint last_code;
  longint last_low;
  longint last_high;
  bit last_known;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR at clock %0d: %s", cycle, text);
    end
  endtask

  // STEERING MONITOR
  task automatic check_steer();
    if (steer_seen >= issued) begin
      fail("steering output with no point issued");
      return;
    end
    if (cycle - issue_cycle[steer_seen] != STEER_LATENCY) begin
      fail($sformatf("steering latency %0d", cycle - issue_cycle[steer_seen]));
    end
    if (steer.az != exp_az[steer_seen] || steer.el != exp_el[steer_seen] ||
        steer.meta != exp_meta[steer_seen]) begin
      fail($sformatf("steering tag of point %0d", steer_seen));
    end
    for (int element = 0; element < K; element++) begin
      int error_c;
      int error_s;
      error_c = (int'($signed(steer.c[element])) <<< TRIG_EXTRA) - exp_trig[steer_seen][2*element];
      error_s = (int'($signed(steer.s[element])) <<< TRIG_EXTRA) -
          exp_trig[steer_seen][2*element+1];
      error_c = error_c < 0 ? -error_c : error_c;
      error_s = error_s < 0 ? -error_s : error_s;
      if (error_c > trig_worst) trig_worst = error_c;
      if (error_s > trig_worst) trig_worst = error_s;
      if (error_c > TRIG_BOUND || error_s > TRIG_BOUND) begin
        fail($sformatf(
             "point %0d element %0d c %0d s %0d, errors %0d %0d (1/256 LSB)",
             steer_seen,
             element,
             $signed(
                 steer.c[element]
             ),
             $signed(
                 steer.s[element]
             ),
             error_c,
             error_s
             ));
      end
    end
    // At 90 and 270 degrees x = 0 exactly, so elements n and K - n have the same phase bit for bit.
    if (steer.az == ANGLE_W'(9000) || steer.az == ANGLE_W'(27000)) begin
      for (int element = 1; element < K; element++) begin
        if (steer.c[element] != steer.c[K-element] || steer.s[element] != steer.s[K-element]) begin
          fail($sformatf(
               "point %0d az %0d el %0d: elements %0d and %0d differ",
               steer_seen,
               steer.az,
               steer.el,
               element,
               K - element
               ));
        end
      end
      axis_points++;
    end
    steer_seen++;
  endtask

  // SPECTRUM MONITOR
  // The code must lie between the codes of the bound's ends. When the bounds of two successive
  // points do not overlap, their codes must be in the same order as the references.
  task automatic check_pval();
    longint code;
    longint reference;
    longint share;
    if (pval_seen >= issued) begin
      fail("spectrum value with no point issued");
      return;
    end
    code = longint'(pval.pcode);
    reference = exp_code[pval_seen];
    if (cycle - issue_cycle[pval_seen] != STEER_LATENCY + SPEC_LATENCY) begin
      fail($sformatf("spectrum latency %0d", cycle - issue_cycle[pval_seen] - STEER_LATENCY));
    end
    if (pval.az != exp_az[pval_seen] || pval.el != exp_el[pval_seen] ||
        pval.meta != exp_meta[pval_seen]) begin
      fail($sformatf("spectrum tag of point %0d", pval_seen));
    end
    if (code != 0 && pval.pcode[PCODE_W-1-:PCODE_EXP_W] == '0) begin
      fail($sformatf("point %0d code %08h has exponent 0", pval_seen, pval.pcode));
    end
    if (code < exp_low[pval_seen] || code > exp_high[pval_seen]) begin
      fail($sformatf(
           "point %0d az %0d el %0d code %08h, reference %08h, allowed %08h to %08h",
           pval_seen,
           pval.az,
           pval.el,
           code,
           reference,
           exp_low[pval_seen],
           exp_high[pval_seen]
           ));
    end
    share = code >= reference ? exp_high[pval_seen] - reference : reference - exp_low[pval_seen];
    if (share > 0) begin
      share = (code >= reference ? code - reference : reference - code) * 1000 / share;
      if (real'(share) / 1000.0 > code_worst) code_worst = real'(share) / 1000.0;
    end
    if (last_known && last_high < exp_low[pval_seen]) begin
      ordered_pairs++;
      if (!(last_code <= code))
        fail($sformatf("point %0d out of order with the one before", pval_seen));
    end
    if (last_known && exp_high[pval_seen] < last_low) begin
      ordered_pairs++;
      if (!(code <= last_code))
        fail($sformatf("point %0d out of order with the one before", pval_seen));
    end
    last_known = 1'b1;
    last_code  = code;
    last_low   = exp_low[pval_seen];
    last_high  = exp_high[pval_seen];
    if (reference != 0 && reference < DEEP_CODE) deep_points++;
    if (reference != 0 && reference < DEEPEST_CODE) deepest_points++;
    if (exp_high[pval_seen] == 0) zero_points++;
    pval_seen++;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && steer.valid) check_steer();
      if (rst_n && pval.valid) check_pval();
    end
  end

  // STIMULUS
  // One number per call, because simulators part in how they fill several wide arguments.
  function automatic longint read_number(input int fd);
    longint value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $display("TEST FAILED: stimulus file ends early");
      $fatal(1);
    end
    return value;
  endfunction

  task automatic load_dwell(input int fd, output int unsigned count);
    logic [RHO_W-1:0] rho;
    logic noise_form;
    logic [RECIP_W-1:0] recip;
    logic [RECIP_SHIFT_W-1:0] shift;
    rho = RHO_W'(read_number(fd));
    noise_form = 1'(read_number(fd));
    recip = RECIP_W'(read_number(fd));
    shift = RECIP_SHIFT_W'(read_number(fd));
    count = 32'(read_number(fd));
    sub.ctx = '0;
    sub.ctx.desc.rho = rho;
    sub.noise_form = noise_form;
    sub.recip = recip;
    sub.recip_shift = shift;
    for (int column = 0; column < K; column++) begin
      for (int element = 0; element < K; element++) begin
        for (int part = 0; part < 4; part++) begin
          sub.col[column][element][part] = COL_W'(read_number(fd));
        end
      end
    end
    for (int element = 0; element < K; element++) begin
      for (int part = 0; part < 3; part++) begin
        sub.gcoef[element][part] = G_W'(read_number(fd));
      end
    end
  endtask

  // Stimulus changes at the falling edge. A reset in mid-traffic drops every point in flight,
  // and the next point goes in the first clock after the reset ends.
  task automatic pulse_reset();
    repeat (STEER_LATENCY / 2) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    steer_seen = issued;
    pval_seen = issued;
    last_known = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic run_points(input int fd, input int unsigned count, input bit reset_mid);
    for (int unsigned index = 0; index < count; index++) begin
      logic [ANGLE_W-1:0] az;
      logic [ANGLE_W-1:0] el;
      logic [META_W-1:0] meta;
      int gap;
      az = ANGLE_W'(read_number(fd));
      el = ANGLE_W'(read_number(fd));
      meta = META_W'(read_number(fd));
      gap = 32'(read_number(fd));
      exp_code[issued] = read_number(fd);
      exp_low[issued] = read_number(fd);
      exp_high[issued] = read_number(fd);
      // Saturation at +-(2^17 - 1) is part of the format, so the reference is clamped too.
      for (int part = 0; part < 2 * K; part++) begin
        exp_trig[issued][part] = 32'(read_number(fd));
        if (exp_trig[issued][part] > TRIG_LIMIT) exp_trig[issued][part] = TRIG_LIMIT;
        if (exp_trig[issued][part] < -TRIG_LIMIT) exp_trig[issued][part] = -TRIG_LIMIT;
      end
      exp_az[issued]   = az;
      exp_el[issued]   = el;
      exp_meta[issued] = meta;
      if (reset_mid && index == count / 2) begin
        pulse_reset();
      end else begin
        repeat (gap) @(negedge clk);
      end
      issue_cycle[issued] = cycle;
      point.valid = 1'b1;
      point.az = az;
      point.el = el;
      point.meta = meta;
      issued++;
      @(negedge clk);
      point.valid = 1'b0;
      point.az = 'x;
      point.el = 'x;
      point.meta = 'x;
    end
  endtask

  initial begin
    string work;
    string path;
    int fd;
    int dwells;
    int unsigned count;
    bit reset_mid;
    cycle = 0;
    issued = 0;
    steer_seen = 0;
    pval_seen = 0;
    errors = 0;
    trig_worst = 0;
    code_worst = 0.0;
    deep_points = 0;
    deepest_points = 0;
    zero_points = 0;
    ordered_pairs = 0;
    axis_points = 0;
    last_known = 1'b0;
    rst_n = 1'b0;
    reset_mid = $test$plusargs("reset_mid");
    if (!$value$plusargs("work=%s", work)) work = ".";
    path = $sformatf("%s/spec_%0d.txt", work, N);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      // a relative work folder is named from the project root, and the simulator runs inside it
      path = $sformatf("spec_%0d.txt", N);
      fd   = $fopen(path, "r");
    end
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end
    point.valid = 1'b0;
    sub.start = 1'b0;
    sub.busy = 1'b0;
    sub.exponent = '0;
    sub.eig = '0;
    sub.sources_max = '0;
    sub.dim = '0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    dwells = 32'(read_number(fd));
    for (int dwell = 0; dwell < dwells; dwell++) begin
      load_dwell(fd, count);
      repeat (4) @(negedge clk);
      run_points(fd, count, reset_mid && dwell < 2);
      repeat (STEER_LATENCY + SPEC_LATENCY + 4) @(negedge clk);
      if (pval_seen != issued || steer_seen != issued) begin
        fail($sformatf(
             "dwell %0d: %0d issued, %0d steered, %0d evaluated",
             dwell,
             issued,
             steer_seen,
             pval_seen
             ));
      end
    end
    $fclose(fd);
    $display(
        "points %0d (%0d below P = 2^-10, %0d below 2^-60, %0d exactly zero), %0d ordered pairs",
        issued, deep_points, deepest_points, zero_points, ordered_pairs);
    $display(
        "worst c/s error %0.3f LSB, worst code error %0.3f of the bound, %0d points at 90 or 270 degrees",
        real'(trig_worst) / real'(1 << TRIG_EXTRA), code_worst, axis_points);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
