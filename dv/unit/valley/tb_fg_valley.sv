// Search and track stage testbench with a behavioural steering and spectrum pipeline.
module tb_fg_valley
  import fg_pkg::*;
#(
  parameter int unsigned N            = 16,
  parameter int unsigned M_MAX        = 6,
  parameter int unsigned SPEC_II      = 1,
  parameter int unsigned PIPE_LATENCY = 61,
  parameter int unsigned POL_LATENCY  = 133,
  parameter string       BUILD        = "large"
);

  localparam int unsigned EMITTERS_MAX = 16;
  localparam int unsigned TIMEOUT = 200000;
  localparam int unsigned RESET_CLOCKS = 3;
  localparam longint CIRCLE = 36000;
  localparam longint ZENITH = 9000;
  localparam longint PCODE_MAX = 64'hFFFF_FFFF;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // INTERFACES AND DUT
  fg_sub_if #(.N(N)) sub ();
  fg_point_if point ();
  fg_pval_if pval ();
  fg_pol_if pol ();
  fg_cmpl_if result ();
  fg_dump_if dump ();
  fg_stat_if stat ();

  fg_valley #(
    .N           (N),
    .M_MAX       (M_MAX),
    .SPEC_II     (SPEC_II),
    .PIPE_LATENCY(PIPE_LATENCY),
    .POL_LATENCY (POL_LATENCY)
  ) dut (
    .clk_i (clk),
    .rst_ni(rst_n),
    .sub   (sub),
    .point (point),
    .pval  (pval),
    .pol   (pol),
    .result(result),
    .dump  (dump),
    .stat  (stat)
  );

  assign result.ready = 1'b1;

  // TEST SPECTRUM
  longint spec_base;
  longint spec_mask;
  longint spec_seed;
  int     spec_emitters;
  longint emitter       [EMITTERS_MAX][5];  // az, el, depth, az weight, el weight

  function automatic longint ripple(longint az, longint el);
    longint h;
    h = (az * 64'd2654435761 + el * 64'd40503 + spec_seed) & PCODE_MAX;
    h = h ^ (h >> 13);
    h = (h * 64'd2246822519) & PCODE_MAX;
    h = h ^ (h >> 16);
    return h & spec_mask;
  endfunction

  function automatic logic [PCODE_W-1:0] spectrum(logic [ANGLE_W-1:0] az, logic [ANGLE_W-1:0] el);
    longint best;
    longint distance;
    longint across;
    longint rise;
    longint value;
    best = spec_base;
    for (int e = 0; e < spec_emitters; e++) begin
      distance = (longint'(az) - emitter[e][0] + 2 * CIRCLE) % CIRCLE;
      if (distance > CIRCLE / 2) begin
        distance = CIRCLE - distance;
      end
      across = (distance * (ZENITH - longint'(el))) >>> 13;
      rise   = longint'(el) - emitter[e][1];
      if (rise < 0) begin
        rise = -rise;
      end
      value = emitter[e][2] + emitter[e][3] * across * across + emitter[e][4] * rise * rise;
      if (value < best) begin
        best = value;
      end
    end
    if (spec_mask != 0) begin
      best = best + ripple(longint'(az), longint'(el));
    end
    if (best > PCODE_MAX) begin
      best = PCODE_MAX;
    end
    return PCODE_W'(best);
  endfunction

  // STEERING AND SPECTRUM STAND-IN
  logic [PIPE_LATENCY-1:0]              line_valid;
  logic [PIPE_LATENCY-1:0][PCODE_W-1:0] line_pcode;
  logic [PIPE_LATENCY-1:0][ANGLE_W-1:0] line_az;
  logic [PIPE_LATENCY-1:0][ANGLE_W-1:0] line_el;
  logic [PIPE_LATENCY-1:0][ META_W-1:0] line_meta;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[PIPE_LATENCY-2:0], point.valid};
    end
    line_pcode <= {line_pcode[PIPE_LATENCY-2:0], spectrum(point.az, point.el)};
    line_az    <= {line_az[PIPE_LATENCY-2:0], point.az};
    line_el    <= {line_el[PIPE_LATENCY-2:0], point.el};
    line_meta  <= {line_meta[PIPE_LATENCY-2:0], point.meta};
  end

  assign pval.valid = line_valid[PIPE_LATENCY-1];
  assign pval.pcode = line_pcode[PIPE_LATENCY-1];
  assign pval.az    = line_az[PIPE_LATENCY-1];
  assign pval.el    = line_el[PIPE_LATENCY-1];
  assign pval.meta  = line_meta[PIPE_LATENCY-1];

  // POLARIZATION STAND-IN
  // Every point of the polarization pass (tag pass 3) returns a state that
  // names its coordinates and list entry.
  function automatic logic [POL_W-1:0] pol_state(logic [ANGLE_W-1:0] az, logic [ANGLE_W-1:0] el,
                                                 logic [2:0] entry);
    return {13'h0B40, entry, el, az, az ^ el ^ 16'h0F0F};
  endfunction

  logic [POL_LATENCY-1:0]            pol_valid_line;
  logic [POL_LATENCY-1:0][POL_W-1:0] pol_state_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pol_valid_line <= '0;
    end else begin
      pol_valid_line <= {
        pol_valid_line[POL_LATENCY-2:0], point.valid && point.meta[15:14] == 2'd3
      };
    end
    pol_state_line <= {
      pol_state_line[POL_LATENCY-2:0], pol_state(point.az, point.el, point.meta[13:11])
    };
  end

  assign pol.valid = pol_valid_line[POL_LATENCY-1];
  assign pol.state = pol_state_line[POL_LATENCY-1];

  // POINT AND RESULT MONITOR
  int        clocks;
  int        start_clock;
  int        result_clock;
  int        points;
  bit [31:0] checksum;
  int        results;
  int        pol_first;  // clocks from the start to the first polarization point

  always_ff @(posedge clk) begin
    clocks <= clocks + 1;
    if (sub.start) begin
      start_clock <= clocks;
      points      <= 0;
      checksum    <= '0;
      pol_first   <= 0;
    end else if (rst_n && point.valid) begin
      points   <= points + 1;
      checksum <= checksum + {point.az, point.el} * 32'(points + 1);
      if (point.meta[15:14] == 2'd3 && pol_first == 0) begin
        pol_first <= clocks - start_clock;
      end
    end
    if (rst_n && result.valid) begin
      results      <= results + 1;
      result_clock <= clocks;
    end
  end

  // DUMP MONITOR
  // Codes must arrive in grid order: azimuth index major, elevation fast.
  int               grid_field        [13];
  int               dump_starts;
  bit               dump_request_seen;
  logic [SEQ_W-1:0] dump_seq_seen;
  logic [ ID_W-1:0] dump_id_seen;
  int               dump_codes;
  int               dump_lasts;
  int               dump_mismatches;
  bit   [     31:0] dump_checksum;

  function automatic logic [PCODE_W-1:0] grid_code(int index);
    longint column;
    longint row;
    logic [ANGLE_W-1:0] az;
    logic [ANGLE_W-1:0] el;
    column = longint'(index) / longint'(grid_field[5]);
    row    = longint'(index) % longint'(grid_field[5]);
    az     = ANGLE_W'((longint'(grid_field[0]) + column * longint'(grid_field[1])) % CIRCLE);
    el     = ANGLE_W'(longint'(grid_field[3]) + row * longint'(grid_field[4]));
    return spectrum(az, el);
  endfunction

  always_ff @(posedge clk) begin
    if (sub.start) begin
      dump_starts     <= 0;
      dump_codes      <= 0;
      dump_lasts      <= 0;
      dump_mismatches <= 0;
      dump_checksum   <= '0;
    end else if (rst_n) begin
      if (dump.start) begin
        dump_starts       <= dump_starts + 1;
        dump_request_seen <= dump.request;
        dump_seq_seen     <= dump.seq;
        dump_id_seen      <= dump.dwell_id;
      end
      if (dump.valid) begin
        dump_codes    <= dump_codes + 1;
        dump_checksum <= dump_checksum + dump.code * 32'(dump_codes + 1);
        if (dump.code != grid_code(dump_codes)) begin
          dump_mismatches <= dump_mismatches + 1;
        end
        if (dump.last) begin
          dump_lasts <= dump_lasts + 1;
          if (dump_codes + 1 != grid_field[2] * grid_field[5]) begin
            dump_mismatches <= dump_mismatches + 1;
          end
        end
      end
    end
  end

  // DWELL DRIVER
  int     fd;
  int     reset_at;
  int     gap;
  longint dwell_field          [   15];
  longint eig                  [    N];
  int     expect_duration;
  int     expect_points;
  longint expect_checksum;
  int     expect_count;
  int     expect_flags;
  int     expect_dump;
  int     expect_dump_count;
  longint expect_dump_checksum;
  longint expect_seed_seq;
  int     expect_table_count;  // seed table after the dwell
  longint expect_table_seq;
  longint expect_source        [M_MAX] [3];

  function automatic int read_value(output longint value);
    return $fscanf(fd, "%d", value);
  endfunction

  // Case files hold 64-bit integers, of which each field keeps its own width.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_dwell();
    longint value;
    int     got;
    got = 0;
    got += read_value(value);
    reset_at = int'(value);
    got += read_value(value);
    gap = int'(value);
    for (int i = 0; i < 13; i++) begin
      got += read_value(value);
      grid_field[i] = int'(value);
    end
    for (int i = 0; i < 15; i++) begin
      got += read_value(dwell_field[i]);
    end
    for (int i = 0; i < int'(N); i++) begin
      got += read_value(eig[i]);
    end
    got += read_value(spec_base);
    got += read_value(spec_mask);
    got += read_value(spec_seed);
    got += read_value(value);
    spec_emitters = int'(value);
    for (int e = 0; e < spec_emitters; e++) begin
      for (int k = 0; k < 5; k++) begin
        got += read_value(emitter[e][k]);
      end
    end
    got += read_value(value);
    expect_duration = int'(value);
    got += read_value(value);
    expect_points = int'(value);
    got += read_value(expect_checksum);
    got += read_value(value);
    expect_count = int'(value);
    got += read_value(value);
    expect_flags = int'(value);
    got += read_value(value);
    expect_dump = int'(value);
    got += read_value(value);
    expect_dump_count = int'(value);
    got += read_value(expect_dump_checksum);
    got += read_value(expect_seed_seq);
    got += read_value(value);
    expect_table_count = int'(value);
    got += read_value(expect_table_seq);
    for (int i = 0; i < int'(M_MAX); i++) begin
      for (int k = 0; k < 3; k++) begin
        got += read_value(expect_source[i][k]);
      end
    end
    if (got != 2 + 13 + 15 + int'(N) + 4 + 5 * spec_emitters + 11 + 3 * int'(M_MAX)) begin
      $error("case file ends early");
      errors++;
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic drive_bank();
    ctx_t ctx;
    ctx                     = '0;
    ctx.grid.az_start       = ANGLE_W'(grid_field[0]);
    ctx.grid.az_step        = ANGLE_W'(grid_field[1]);
    ctx.grid.az_count       = AZ_COUNT_W'(grid_field[2]);
    ctx.grid.el_start       = ANGLE_W'(grid_field[3]);
    ctx.grid.el_step        = ANGLE_W'(grid_field[4]);
    ctx.grid.el_count       = EL_COUNT_W'(grid_field[5]);
    ctx.grid.full_circle    = grid_field[6][0];
    ctx.grid.fine_step      = ANGLE_W'(grid_field[7]);
    ctx.grid.fine_size      = WIN_W'(grid_field[8]);
    ctx.grid.mid_step       = ANGLE_W'(grid_field[9]);
    ctx.grid.mid_size       = WIN_W'(grid_field[10]);
    ctx.grid.recentre_along = WIN_W'(grid_field[11]);
    ctx.grid.recentre_across = WIN_W'(grid_field[12]);
    ctx.desc.sources        = SRC_W'(dwell_field[0]);
    ctx.thresh.depth_thresh = FLOOR_W'(dwell_field[2]);
    ctx.thresh.merge_sep    = SEP_W'(dwell_field[13]);
    ctx.flags               = FLAG_W'(dwell_field[6]);
    ctx.seq                 = SEQ_W'(dwell_field[7]);
    ctx.desc.dwell_id       = ID_W'(dwell_field[8]);
    ctx.desc.snapshots      = LEN_W'(dwell_field[9]);
    ctx.desc.start_time     = TIME_W'(dwell_field[10]);
    ctx.end_time            = TIME_W'(dwell_field[11]);
    ctx.end_cycle           = 32'(dwell_field[12]);
    ctx.desc.dump           = 1'(expect_dump);
    ctx.desc.track          = dwell_field[14][0];
    sub.ctx                 = ctx;
    sub.sources_max         = DIM_W'(dwell_field[1]);
    sub.dim                 = DIM_W'(dwell_field[3]);
    sub.noise_form          = dwell_field[4][0];
    sub.exponent            = EXP_W'(dwell_field[5]);
    for (int i = 0; i < int'(N); i++) begin
      sub.eig[i] = EIG_W'(eig[i]);
    end
  endtask

  // The unit captures the bank at start, so the bank is scrambled while it runs.
  task automatic scramble_bank();
    ctx_t noise;
    for (int i = 0; i < $bits(ctx_t); i++) begin
      noise[i] = 1'($urandom);
    end
    sub.ctx         = noise;
    sub.sources_max = DIM_W'($urandom);
    sub.dim         = DIM_W'($urandom);
    sub.noise_form  = 1'($urandom);
    sub.exponent    = EXP_W'($urandom);
    for (int i = 0; i < int'(N); i++) begin
      sub.eig[i] = $urandom;
    end
  endtask

  task automatic check(string what, longint got, longint want);
    if (got != want) begin
      $display("TEST FAILED: dwell from clock %0d: %s is %0d, expected %0d", start_clock, what,
               got, want);
      errors++;
    end
  endtask

  task automatic check_record();
    record_t record;
    record = result.record;
    check("kind", longint'(result.kind), longint'(CMPL_RESULT));
    check("seq", longint'(record.seq), dwell_field[7]);
    check("dwell_id", longint'(record.dwell_id), dwell_field[8]);
    check("flags", longint'(record.flags), longint'(expect_flags));
    check("sources", longint'(record.sources), longint'(expect_count));
    check("dim", longint'(record.dim), dwell_field[3]);
    check("exponent", longint'(record.exponent), dwell_field[5]);
    check("snapshots", longint'(record.snapshots), dwell_field[9]);
    check("start_time", longint'(record.start_time), dwell_field[10]);
    check("end_time", longint'(record.end_time), dwell_field[11]);
    check("end_cycle", longint'(record.end_cycle), dwell_field[12]);
    check("dump_beats", longint'(record.dump_beats), 0);
    check("seed_seq", longint'(record.seed_seq), expect_seed_seq);
    for (int i = 0; i < int'(N_MAX); i++) begin
      check($sformatf("eig[%0d]", i), longint'(record.eig[i]),
            (i < int'(N)) ? (eig[i] & PCODE_MAX) : 0);
    end
    for (int i = 0; i < int'(M_LIMIT); i++) begin
      check($sformatf("az[%0d]", i), longint'(record.az[i]),
            (i < int'(M_MAX)) ? expect_source[i][0] : 0);
      check($sformatf("el[%0d]", i), longint'(record.el[i]),
            (i < int'(M_MAX)) ? expect_source[i][1] : 0);
      check($sformatf("depth[%0d]", i), longint'(record.depth[i]),
            (i < int'(M_MAX)) ? expect_source[i][2] : 0);
      check($sformatf("pol[%0d]", i), longint'(record.pol[i]),
            (i < expect_count) ? longint'(pol_state(
            ANGLE_W'(expect_source[i][0]), ANGLE_W'(expect_source[i][1]), 3'(i))) : 0);
    end
  endtask

  // The seed table is read straight from the unit, after every dwell.
  task automatic check_table();
    check("seed count", longint'($countones(dut.u_seeds.table_valid_q)),
          longint'(expect_table_count));
    check("seed table seq", longint'(dut.u_seeds.table_seq_q), expect_table_seq);
  endtask

  task automatic run_dwell(int index);
    int results_before;
    repeat (gap) @(negedge clk);
    drive_bank();
    sub.start = 1'b1;
    results_before = results;
    @(negedge clk);
    sub.start = 1'b0;
    scramble_bank();

    if (reset_at != 0) begin
      while (clocks < start_clock + reset_at) @(negedge clk);
      rst_n = 1'b0;
      repeat (RESET_CLOCKS) @(negedge clk);
      check("busy in reset", longint'(sub.busy), 0);
      check("stage busy in reset", longint'(stat.stage_b_busy), 0);
      check("point in reset", longint'(point.valid), 0);
      check("results of a reset dwell", longint'(results) - longint'(results_before), 0);
      check_table();
      rst_n = 1'b1;
      $display("dwell %0d: reset %0d clocks after start", index, reset_at);
      return;
    end

    while (results == results_before && clocks < start_clock + int'(TIMEOUT)) @(negedge clk);
    check("result seen", longint'(results) - longint'(results_before), 1);
    check("duration", longint'(result_clock) - longint'(start_clock), longint'(expect_duration));
    check("points issued", longint'(points), longint'(expect_points));
    check("issue checksum", longint'(checksum), expect_checksum);
    check_record();
    check_table();
    check("busy after completion", longint'(sub.busy), 0);
    check("dump starts", longint'(dump_starts), 1);
    check("dump request", longint'(dump_request_seen), longint'(expect_dump));
    check("dump seq", longint'(dump_seq_seen), dwell_field[7]);
    check("dump dwell_id", longint'(dump_id_seen), dwell_field[8]);
    check("dump codes", longint'(dump_codes), longint'(expect_dump_count));
    check("dump last flags", longint'(dump_lasts), longint'(expect_dump));
    check("dump codes off the grid", longint'(dump_mismatches), 0);
    check("dump checksum", longint'(dump_checksum), expect_dump_checksum);
    $display("dwell %0d: %0s, %0d clocks, %0d points, %0d sources, %0d dump codes, %0s %0d",
             index, dwell_field[14][0] ? "track" : "search", result_clock - start_clock, points,
             result.record.sources, dump_codes, "first polarization point at", pol_first);
  endtask

  initial begin
    string  work;
    string  case_name;
    string  path;
    longint header    [6];
    int     got;

    errors    = 0;
    rst_n     = 1'b0;
    sub.start = 1'b0;
    scramble_bank();
    if (!$value$plusargs("work=%s", work)) begin
      work = ".";
    end
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "corners";
    end
    path = {work, "/", BUILD, "_", case_name, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    got = 0;
    for (int i = 0; i < 6; i++) begin
      got += read_value(header[i]);
    end
    if (got != 6 || header[0] != longint'(PIPE_LATENCY) || header[1] != longint'(SPEC_II) ||
        header[2] != longint'(M_MAX) || header[3] != longint'(N) ||
        header[4] != longint'(POL_LATENCY)) begin
      $fatal(1, "case file %s does not match the testbench parameters", path);
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int d = 0; d < int'(header[5]); d++) begin
      read_dwell();
      run_dwell(d);
    end
    repeat (POL_LATENCY + 10) @(negedge clk);
    $fclose(fd);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
