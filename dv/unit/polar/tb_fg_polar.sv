// Polarization unit against float64 pencils with the specification's arithmetic bound.
module tb_fg_polar #(
    parameter int unsigned N    = 16,
    parameter string       NAME = "large"
);
  import fg_pkg::*;

  localparam int unsigned K = N / 2;
  localparam int unsigned LATENCY = 80;
  localparam int unsigned SETUP_WAIT = 60;
  localparam int unsigned DRAIN_WAIT = 120;
  localparam int unsigned MAX_PENCILS = 4096;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned RESET_CLOCKS = 3;
  localparam int unsigned RESET_EVERY = 97;  // pencils between resets with +reset_mid

  logic clk;
  logic rst_n;
  int unsigned cycle;

  fg_sub_if #(.N(N)) sub ();
  fg_pencil_if pencil ();
  fg_pol_if pol ();

  fg_polar #(
      .N(N)
  ) u_polar (
      .clk_i (clk),
      .rst_ni(rst_n),
      .sub   (sub),
      .pencil(pencil),
      .pol   (pol)
  );

  // EXPECTED VALUES
  int unsigned issued;
  int unsigned seen;
  int unsigned issue_cycle[MAX_PENCILS];
  int exp_tilt[MAX_PENCILS];
  int exp_tolerance[MAX_PENCILS];
  int exp_code_low[MAX_PENCILS][2];
  int exp_code_high[MAX_PENCILS][2];
  int exp_marks[MAX_PENCILS];
  int exp_care[MAX_PENCILS];
  int unsigned errors;
  int unsigned tilt_checked;
  int unsigned open_marks;
  int unsigned mark_count[3];
  int worst_share;  // tilt error in thousandths of its tolerance
  int unsigned resets;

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

  // A reset discards the pencils in flight, and none of their states may appear.
  task automatic apply_reset();
    rst_n <= 1'b0;
    pencil.valid <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    seen = issued;
    rst_n <= 1'b1;
    resets++;
    @(posedge clk);
    sub.start <= 1'b1;
    @(posedge clk);
    sub.start <= 1'b0;
    repeat (SETUP_WAIT) @(posedge clk);
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && pol.valid) begin
      if (seen >= issued) begin
        fail("polarization state with no pencil of the pass");
      end else begin
        int tilt;
        int distance;
        int marks;
        int code[2];
        if (cycle - issue_cycle[seen] != LATENCY) begin
          fail($sformatf("pencil %0d latency %0d", seen, cycle - issue_cycle[seen]));
        end
        tilt = int'(pol.state[15:0]);
        marks = int'(pol.state[18:16]);
        code[0] = int'(pol.state[47:32]);
        code[1] = int'(pol.state[63:48]);
        if (pol.state[31:19] != '0) begin
          fail($sformatf("pencil %0d reserved bits %h", seen, pol.state[31:19]));
        end
        if (tilt > 17999 || (marks != 0 && tilt != 0)) begin
          fail($sformatf("pencil %0d tilt %0d with marks %b", seen, tilt, marks));
        end
        if ((marks & exp_care[seen]) != (exp_marks[seen] & exp_care[seen])) begin
          fail($sformatf(
               "pencil %0d marks %b, expected %b where %b",
               seen,
               marks,
               exp_marks[seen],
               exp_care[seen]
               ));
        end
        if (exp_care[seen] != 7) open_marks++;
        for (int bit_index = 0; bit_index < 3; bit_index++) begin
          if (marks[bit_index]) mark_count[bit_index]++;
        end
        for (int index = 0; index < 2; index++) begin
          if (code[index] < exp_code_low[seen][index] || code[index] > exp_code_high[seen][index])
          begin
            fail($sformatf(
                 "pencil %0d mu%0d code %h outside %h to %h",
                 seen,
                 index + 1,
                 code[index],
                 exp_code_low[seen][index],
                 exp_code_high[seen][index]
                 ));
          end
        end
        if (code[0] > code[1]) begin
          fail($sformatf("pencil %0d mu1 code above mu2 code", seen));
        end
        if (marks == 0 && exp_tolerance[seen] < 9000) begin
          distance = tilt - exp_tilt[seen];
          if (distance < 0) distance = -distance;
          if (distance > 9000) distance = 18000 - distance;
          tilt_checked++;
          if (distance * 1000 / exp_tolerance[seen] > worst_share) begin
            worst_share = distance * 1000 / exp_tolerance[seen];
          end
          if (distance > exp_tolerance[seen]) begin
            fail($sformatf(
                 "pencil %0d tilt %0d, reference %0d, tolerance %0d",
                 seen,
                 tilt,
                 exp_tilt[seen],
                 exp_tolerance[seen]
                 ));
          end
        end
      end
      seen++;
    end
  end

  // STIMULUS
  initial begin : main
    string work;
    string path;
    int fd;
    string kind;
    int count;
    longint value;
    int noise_form;
    int ratio;
    int el_min;
    longint recip;
    int recip_shift;
    int gap;
    int meta;
    longint terms[3];
    int shift;
    int az;
    int el;
    int selected;
    bit reset_mid;
    int unsigned pencils;

    rst_n = 1'b0;
    sub.start = 1'b0;
    sub.ctx = '0;
    sub.exponent = '0;
    sub.eig = '0;
    sub.sources_max = '0;
    sub.dim = '0;
    sub.noise_form = 1'b0;
    sub.col = '0;
    sub.gcoef = '0;
    sub.recip = '0;
    sub.recip_shift = '0;
    pencil.valid = 1'b0;
    pencil.plus = '0;
    pencil.minus = '0;
    pencil.mixed = '0;
    pencil.shift = '0;
    pencil.az = '0;
    pencil.el = '0;
    pencil.meta = '0;

    reset_mid = $test$plusargs("reset_mid");
    if (!$value$plusargs("work=%s", work)) work = ".";
    path = {work, "/polar_", NAME, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $finish;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    forever begin
      count = $fscanf(fd, " %s", kind);
      if (count != 1 || kind == "E") break;
      if (kind == "D") begin
        pencil.valid <= 1'b0;
        repeat (DRAIN_WAIT) @(posedge clk);
        void'($fscanf(fd, " %d %d %d %d %d", noise_form, ratio, el_min, recip, recip_shift));
        for (int element = 0; element < K; element++) begin
          for (int term = 0; term < 3; term++) begin
            void'($fscanf(fd, " %d", value));
            sub.gcoef[element][term] <= G_W'(value);
          end
        end
        sub.noise_form <= noise_form[0];
        sub.recip <= RECIP_W'(recip);
        sub.recip_shift <= RECIP_SHIFT_W'(recip_shift);
        sub.ctx.thresh.pol_ratio <= POL_RATIO_W'(ratio);
        sub.ctx.thresh.pol_el_min <= ANGLE_W'(el_min);
        sub.start <= 1'b1;
        @(posedge clk);
        sub.start <= 1'b0;
        repeat (SETUP_WAIT) @(posedge clk);
      end else begin
        void'($fscanf(
            fd,
            " %d %d %d %d %d %d %d %d %d",
            gap,
            meta,
            terms[0],
            terms[1],
            terms[2],
            shift,
            az,
            el,
            selected
        ));
        void'($fscanf(
            fd,
            " %d %d %d %d %d %d %d %d",
            exp_tilt[issued],
            exp_tolerance[issued],
            exp_code_low[issued][0],
            exp_code_high[issued][0],
            exp_code_low[issued][1],
            exp_code_high[issued][1],
            exp_marks[issued],
            exp_care[issued]
        ));
        // Drop the strobe only ahead of a real gap. A back-to-back pencil must not see a
        // second write to valid in the same time step, which Verilator 5.052 loses.
        if (gap > 1) begin
          pencil.valid <= 1'b0;
          repeat (gap - 1) @(posedge clk);
        end
        pencil.valid <= 1'b1;
        pencil.plus <= 37'(terms[0]);
        pencil.minus <= 37'(terms[1]);
        pencil.mixed <= 37'(terms[2]);
        pencil.shift <= 7'(shift);
        pencil.az <= ANGLE_W'(az);
        pencil.el <= ANGLE_W'(el);
        pencil.meta <= META_W'(meta);
        @(posedge clk);
        if (selected != 0) begin
          issue_cycle[issued] = cycle;
          issued++;
        end
        pencils++;
        if (reset_mid && pencils % RESET_EVERY == 0) begin
          apply_reset();
        end
      end
    end

    pencil.valid <= 1'b0;
    repeat (DRAIN_WAIT) @(posedge clk);
    if (seen != issued) fail($sformatf("%0d states for %0d pencils of the pass", seen, issued));
    $display(
        "%0d states, %0d tilts checked, worst tilt error %0d/1000 of its bound, %0d open marks",
        seen, tilt_checked, worst_share, open_marks);
    $display("marks set: ratio %0d, spread %0d, elevation %0d", mark_count[0], mark_count[1],
             mark_count[2]);
    if (reset_mid) begin
      $display("%0d resets", resets);
      if (resets == 0) fail("no reset applied");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
