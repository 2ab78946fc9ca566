// Jacobi unit testbench against a reference eigendecomposition.
module tb_fg_jacobi
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter string CASES = "cases_n16.txt"
) ();

  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned TOP = 3;
  localparam int unsigned READ_LATENCY = 2;
  localparam int ZERO_FAMILY = 4;  // family code of the all-zero matrices
  localparam real FIELD_SCALE = 16.0;  // eigenvalue field per mantissa unit
  localparam real EVEC_SCALE = 2.0 ** EVEC_FRAC;
  localparam real EIG_BOUND = 2.0 ** (-14);
  localparam real ORTH_BOUND = 2.0 ** (-16);
  localparam real TRACE_BOUND = 2.0 ** (-18);
  localparam real PROJ_BOUND = 2.0 ** (-12);
  localparam int NORM_SWEEPS = 30;
  localparam real NORM_TOLERANCE = 2.0 ** (-80);  // off-diagonal over total sum of squares

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CYCLE WATCHDOG
  // A dwell never takes more than the longest schedule; a hang is a failure.
  longint unsigned watchdog_limit;

  initial watchdog_limit = 64'hFFFF_FFFF;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $error("watchdog: no progress after %0d clocks", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // DEVICE UNDER TEST
  fg_mat_if #(.N(N)) mat ();
  fg_eig_if #(.N(N)) eigen ();
  fg_stat_if stat ();

  fg_jacobi #(
      .N(N)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .mat   (mat),
      .eigen (eigen),
      .stat  (stat)
  );

  // CASE DATA
  int mant[ENTRIES];
  real ref_eig[N];
  int gap_ok[TOP];
  real ref_vec[TOP][N];
  int case_index;
  int case_family;

  // subspace references, vectors as [rank][component]
  int held[N-1];  // gap below rank r+1 wide enough for the check
  real sigma[N-1];
  real eigh_vec[N][N];
  real model_vec[N][N];  // float Jacobi of the model at the run's sweeps
  real block_proj[N][N];
  real eigh_proj[N][N];
  real model_proj[N][N];
  real diff[N][N];

  logic signed [JAC_W-1:0] hw_eig[N];
  logic signed [JAC_W-1:0] held_eig[N];
  real hw_vec[N][N];  // [eigenvalue index][component]
  int order[N];  // hardware eigenvalues, descending

  // worst figures
  real worst_eig;
  real worst_orth;
  real worst_orth_norm;  // largest absolute row sum of V^T V - I, at least its 2-norm
  real worst_trace;
  real worst_proj;
  real worst_ratio;  // sin(theta) over its bound
  real worst_backward;  // implied backward error over the largest eigenvalue
  int worst_eig_case;
  int worst_ratio_case;
  int worst_ratio_rank;
  int worst_backward_case;
  int worst_backward_rank;
  int failures;

  // STIMULUS FILE
  function automatic int read_case(input int fd);
    int code;
    code = $fscanf(fd, "%d %d", case_index, case_family);
    if (code != 2) begin
      return 0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      code = $fscanf(fd, "%d", mant[e]);
    end
    for (int i = 0; i < N; i++) begin
      code = $fscanf(fd, "%f", ref_eig[i]);
    end
    for (int r = 0; r < TOP; r++) begin
      code = $fscanf(fd, "%d", gap_ok[r]);
    end
    for (int r = 0; r < TOP; r++) begin
      for (int n = 0; n < N; n++) begin
        code = $fscanf(fd, "%f", ref_vec[r][n]);
      end
    end
    return code;
  endfunction

  // Returns the block's case index, or -1 for a short block.
  function automatic int read_subspace(input int fd);
    int index;
    int fields;
    if ($fscanf(fd, "%d", index) != 1) begin
      return -1;
    end
    fields = 0;
    for (int r = 0; r < N - 1; r++) begin
      if ($fscanf(fd, "%d", held[r]) == 1) fields++;
    end
    for (int r = 0; r < N - 1; r++) begin
      if ($fscanf(fd, "%f", sigma[r]) == 1) fields++;
    end
    for (int k = 0; k < N; k++) begin
      for (int n = 0; n < N; n++) begin
        if ($fscanf(fd, "%f", eigh_vec[k][n]) == 1) fields++;
      end
    end
    for (int k = 0; k < N; k++) begin
      for (int n = 0; n < N; n++) begin
        if ($fscanf(fd, "%f", model_vec[k][n]) == 1) fields++;
      end
    end
    return fields == 2 * (N - 1) + 2 * N * N ? index : -1;
  endfunction

  function automatic string subspace_path(input string work, input int sweeps);
    string stem;
    stem = CASES.substr(0, CASES.len() - 5);
    return {work, "/", stem, $sformatf("_s%0d_subspace.txt", sweeps)};
  endfunction

  // Scans a whole file for one case, for the extra sweep on the last case.
  function automatic bit find_subspace(input string path, input int index);
    int fd;
    int found;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    do begin
      found = read_subspace(fd);
    end while (found >= 0 && found != index);
    $fclose(fd);
    return found == index;
  endfunction

  // DWELL
  // Entry e of the upper triangle in row-major order.
  task automatic drive_entry(input int e);
    int row;
    int first;
    row   = 0;
    first = 0;
    while (e >= first + N - row) begin
      first += N - row;
      row++;
    end
    mat.valid = 1'b1;
    mat.row   = IDX_W'(row);
    mat.col   = IDX_W'(row + e - first);
    mat.value = MANT_W'(mant[e]);
  endtask

  task automatic start_dwell(input logic [SWEEP_W-1:0] sweeps);
    ctx_t ctx;
    while (!mat.ready) @(negedge clk);
    ctx = '0;
    ctx.desc.sweeps = sweeps;
    ctx.seq = SEQ_W'(case_index);
    mat.start = 1'b1;
    mat.ctx = ctx;
    mat.exponent = EXP_W'(case_index);
    mat.zero = case_family == ZERO_FAMILY;
    @(negedge clk);
    mat.start = 1'b0;
  endtask

  // Reset after the given number of clocks into a dwell, or two clocks into
  // the result hold when the count is negative. The unit must be idle and
  // ready in the first clock after the reset.
  task automatic interrupted_dwell(input int after);
    start_dwell(SWEEP_W'(2));
    if (after < 0) begin
      for (int e = 0; e < ENTRIES; e++) begin
        drive_entry(e);
        @(negedge clk);
      end
      mat.valid = 1'b0;
      while (!eigen.done) @(negedge clk);
      repeat (2) @(negedge clk);
    end else begin
      for (int k = 0; k < after; k++) begin
        if (k < ENTRIES) begin
          drive_entry(k);
        end else begin
          mat.valid = 1'b0;
        end
        @(negedge clk);
      end
      mat.valid = 1'b0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!mat.ready || eigen.done || stat.stage_a_busy) begin
      $display("reset after %0d clocks: unit not idle in the first clock after reset", after);
      failures++;
    end
  endtask

  // With early set, the results are released in the clock in which done
  // rises, and only the eigenvalues are taken.
  task automatic run_dwell(input logic [SWEEP_W-1:0] sweeps, input bit early, output int clocks);
    int start_cycle;
    int e;

    start_dwell(sweeps);
    start_cycle = cycle;

    for (e = 0; e < ENTRIES; e++) begin
      drive_entry(e);
      @(negedge clk);
    end
    mat.valid = 1'b0;

    while (!eigen.done) @(negedge clk);
    clocks = cycle - start_cycle;
    if (eigen.ctx.seq != SEQ_W'(case_index) || eigen.exponent != EXP_W'(case_index)) begin
      $display("case %0d: context not held", case_index);
      failures++;
    end

    for (int i = 0; i < N; i++) begin
      hw_eig[i] = eigen.eig[i];
    end

    if (early) begin
      eigen.release_results = 1'b1;
      @(negedge clk);
      eigen.release_results = 1'b0;
      if (!mat.ready || eigen.done) begin
        $display("case %0d: not idle after a release in the first clock of done", case_index);
        failures++;
      end
      return;
    end

    // pipelined eigenvector reads
    for (int k = 0; k < N + READ_LATENCY; k++) begin
      if (k >= READ_LATENCY) begin
        for (int n = 0; n < N; n++) begin
          hw_vec[k-READ_LATENCY][n] = real'($signed(eigen.rd_data[n])) / EVEC_SCALE;
        end
      end
      eigen.rd_en  = k < N;
      eigen.rd_col = IDX_W'(k % N);
      @(negedge clk);
    end
    eigen.rd_en = 1'b0;

    repeat ($urandom_range(3)) @(negedge clk);
    eigen.release_results = 1'b1;
    @(negedge clk);
    eigen.release_results = 1'b0;
  endtask

  // CHECKS
  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real log2_of(input real value);
    return value > 0.0 ? $ln(value) / $ln(2.0) : -99.0;
  endfunction

  // SPECTRAL NORM
  function automatic real off_diagonal();
    real sum;
    sum = 0.0;
    for (int p = 0; p < N; p++) begin
      for (int q = p + 1; q < N; q++) begin
        sum += 2.0 * diff[p][q] * diff[p][q];
      end
    end
    return sum;
  endfunction

  function automatic void rotate_sweep();
    real theta;
    real t;
    real c;
    real s;
    real x;
    real y;
    for (int p = 0; p < N; p++) begin
      for (int q = p + 1; q < N; q++) begin
        if (diff[p][q] != 0.0) begin
          theta = (diff[q][q] - diff[p][p]) / (2.0 * diff[p][q]);
          if (magnitude(theta) > 2.0 ** 60) begin
            t = 0.5 / magnitude(theta);
          end else begin
            t = 1.0 / (magnitude(theta) + $sqrt(theta * theta + 1.0));
          end
          if (theta < 0.0) t = -t;
          c = 1.0 / $sqrt(t * t + 1.0);
          s = t * c;
          for (int k = 0; k < N; k++) begin
            x = diff[k][p];
            y = diff[k][q];
            diff[k][p] = c * x - s * y;
            diff[k][q] = s * x + c * y;
          end
          for (int k = 0; k < N; k++) begin
            x = diff[p][k];
            y = diff[q][k];
            diff[p][k] = c * x - s * y;
            diff[q][k] = s * x + c * y;
          end
          diff[p][q] = 0.0;
          diff[q][p] = 0.0;
        end
      end
    end
  endfunction

  // Largest absolute eigenvalue of the symmetric diff, which is overwritten.
  // The remaining off-diagonal norm is added to the result, so that a sweep
  // limit reached before convergence can only make a case fail.
  function automatic real spectral_norm();
    real total;
    real off;
    real largest;
    total = 0.0;
    for (int a = 0; a < N; a++) begin
      for (int b = 0; b < N; b++) begin
        total += diff[a][b] * diff[a][b];
      end
    end
    if (total == 0.0) begin
      return 0.0;
    end

    off = off_diagonal();
    for (int sweep = 0; sweep < NORM_SWEEPS && off > NORM_TOLERANCE * total; sweep++) begin
      rotate_sweep();
      off = off_diagonal();
    end

    largest = 0.0;
    for (int i = 0; i < N; i++) begin
      if (magnitude(diff[i][i]) > largest) largest = magnitude(diff[i][i]);
    end
    return largest + $sqrt(off);
  endfunction

  // 2-norm of the block's projector less a reference projector, the sine of their angle.
  function automatic real projector_distance(input real ref_proj[N][N]);
    for (int a = 0; a < N; a++) begin
      for (int b = 0; b < N; b++) begin
        diff[a][b] = block_proj[a][b] - ref_proj[a][b];
      end
    end
    return spectral_norm();
  endfunction

  task automatic check_case(input int sweeps);
    real scale;
    real err;
    real worst;
    real trace_hw;
    real trace_ref;
    real dot;
    real row_sum;
    real proj_hw;
    real proj_ref;
    real sin_eigh;
    real sin_model;
    real sin_near;
    real ratio;
    real backward;
    int  rank;

    // descending order, ties to the lower index
    for (int i = 0; i < N; i++) begin
      rank = 0;
      for (int j = 0; j < N; j++) begin
        if (hw_eig[j] > hw_eig[i] || (hw_eig[j] == hw_eig[i] && j < i)) begin
          rank++;
        end
      end
      order[rank] = i;
    end

    scale = ref_eig[0] > 1.0 ? ref_eig[0] : 1.0;

    if ($test$plusargs("verbose")) begin
      for (int k = 0; k < N; k++) begin
        $display("case %0d rank %0d: eig[%0d] %g, reference %g", case_index, k, order[k],
                 real'(hw_eig[order[k]]) / FIELD_SCALE, ref_eig[k]);
      end
    end

    // eigenvalues
    worst = 0.0;
    for (int k = 0; k < N; k++) begin
      err = magnitude(real'(hw_eig[order[k]]) / FIELD_SCALE - ref_eig[k]) / scale;
      if (err > worst) worst = err;
    end
    if (worst > worst_eig) begin
      worst_eig = worst;
      worst_eig_case = case_index;
    end
    if (worst > EIG_BOUND) begin
      $display("case %0d (family %0d, %0d sweeps): eigenvalue error %g of the largest", case_index,
               case_family, sweeps, worst);
      failures++;
    end

    // orthonormality
    worst = 0.0;
    for (int a = 0; a < N; a++) begin
      row_sum = 0.0;
      for (int b = 0; b < N; b++) begin
        dot = 0.0;
        for (int n = 0; n < N; n++) begin
          dot += hw_vec[a][n] * hw_vec[b][n];
        end
        err = magnitude(dot - (a == b ? 1.0 : 0.0));
        row_sum += err;
        if (err > worst) worst = err;
      end
      if (row_sum > worst_orth_norm) worst_orth_norm = row_sum;
    end
    if (worst > worst_orth) worst_orth = worst;
    if (worst > ORTH_BOUND) begin
      $display("case %0d: V^T V off identity by %g", case_index, worst);
      failures++;
    end

    // trace
    trace_hw  = 0.0;
    trace_ref = 0.0;
    for (int i = 0; i < N; i++) begin
      trace_hw += real'(hw_eig[i]) / FIELD_SCALE;
      trace_ref += real'(mant[i*N-i*(i-1)/2]);
    end
    err = magnitude(trace_hw - trace_ref) / scale;
    if (err > worst_trace) worst_trace = err;
    if (err > TRACE_BOUND) begin
      $display("case %0d: trace off by %g of the largest eigenvalue", case_index, err);
      failures++;
    end

    // signal-subspace projectors
    for (int r = 1; r <= TOP; r++) begin
      if (gap_ok[r-1] != 0) begin
        worst = 0.0;
        for (int a = 0; a < N; a++) begin
          for (int b = 0; b < N; b++) begin
            proj_hw  = 0.0;
            proj_ref = 0.0;
            for (int k = 0; k < r; k++) begin
              proj_hw += hw_vec[order[k]][a] * hw_vec[order[k]][b];
              proj_ref += ref_vec[k][a] * ref_vec[k][b];
            end
            err = magnitude(proj_hw - proj_ref);
            if (err > worst) worst = err;
          end
        end
        if (worst > worst_proj) worst_proj = worst;
        if (worst > PROJ_BOUND) begin
          $display("case %0d: rank-%0d projector off by %g", case_index, r, worst);
          failures++;
        end
      end
    end

    // leading subspaces against the nearer reference
    for (int a = 0; a < N; a++) begin
      for (int b = 0; b < N; b++) begin
        block_proj[a][b] = 0.0;
        eigh_proj[a][b]  = 0.0;
        model_proj[a][b] = 0.0;
      end
    end
    for (int r = 1; r < N; r++) begin
      for (int a = 0; a < N; a++) begin
        for (int b = 0; b < N; b++) begin
          block_proj[a][b] += hw_vec[order[r-1]][a] * hw_vec[order[r-1]][b];
          eigh_proj[a][b] += eigh_vec[r-1][a] * eigh_vec[r-1][b];
          model_proj[a][b] += model_vec[r-1][a] * model_vec[r-1][b];
        end
      end
      if (held[r-1] != 0) begin
        sin_eigh = projector_distance(eigh_proj);
        sin_model = projector_distance(model_proj);

        sin_near = sin_eigh < sin_model ? sin_eigh : sin_model;
        ratio = sigma[r-1] > 0.0 ? sin_near / sigma[r-1] : 1.0e300;  // no bound fails
        backward = sin_near * (ref_eig[r-1] - ref_eig[r]) / (1.0 + sin_near) / scale;
        if ($test$plusargs("verbose")) begin
          $display("case %0d rank %0d: sin %g to the reference, %g to the model, bound %g",
                   case_index, r, sin_eigh, sin_model, sigma[r-1]);
        end
        if (ratio > worst_ratio) begin
          worst_ratio = ratio;
          worst_ratio_case = case_index;
          worst_ratio_rank = r;
        end
        if (backward > worst_backward) begin
          worst_backward = backward;
          worst_backward_case = case_index;
          worst_backward_rank = r;
        end
        if (ratio > 1.0) begin
          $display("case %0d (family %0d, %0d sweeps): rank-%0d subspace at sin %g, bound %g",
                   case_index, case_family, sweeps, r, sin_near, sigma[r-1]);
          failures++;
        end
      end
    end

    // an all-zero matrix must come out exactly
    if (case_family == ZERO_FAMILY) begin
      for (int i = 0; i < N; i++) begin
        for (int n = 0; n < N; n++) begin
          if (hw_eig[i] != 0 || hw_vec[i][n] != (i == n ? 1.0 : 0.0)) begin
            $display("case %0d: zero matrix not returned as zero eigenvalues and identity",
                     case_index);
            failures++;
            return;
          end
        end
      end
    end
  endtask

  // RUN
  initial begin
    string work;
    string path;
    int fd;
    int subspace_fd;
    int count;
    int sweeps;
    int clocks;
    int first_clocks;
    int extra_clocks;
    int done_cases;
    int step_clocks;

    rst_n = 1'b0;
    cycle = 0;
    mat.start = 1'b0;
    mat.ctx = '0;
    mat.exponent = '0;
    mat.zero = 1'b0;
    mat.valid = 1'b0;
    mat.row = '0;
    mat.col = '0;
    mat.value = '0;
    eigen.rd_en = 1'b0;
    eigen.rd_col = '0;
    eigen.release_results = 1'b0;
    worst_eig = 0.0;
    worst_orth = 0.0;
    worst_orth_norm = 0.0;
    worst_trace = 0.0;
    worst_proj = 0.0;
    worst_ratio = 0.0;
    worst_backward = 0.0;
    worst_eig_case = -1;
    worst_ratio_case = -1;
    worst_ratio_rank = 0;
    worst_backward_case = -1;
    worst_backward_rank = 0;
    failures = 0;
    first_clocks = 0;
    done_cases = 0;

    if (!$value$plusargs("work=%s", work)) work = ".";
    if (!$value$plusargs("count=%d", count)) count = 200;
    if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 6;
    watchdog_limit = longint'(count + 8) * longint'(ENTRIES + 8 * (N - 1) * 200 + 1000);
    path = {work, "/", CASES};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      $display("TEST FAILED");
      $finish;
    end
    path = subspace_path(work, sweeps);
    subspace_fd = $fopen(path, "r");
    if (subspace_fd == 0) begin
      $display("cannot open %s", path);
      $display("TEST FAILED");
      $finish;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (done_cases < count && read_case(
        fd
    ) > 0) begin
      if (read_subspace(subspace_fd) != case_index) begin
        $display("case %0d: subspace data missing or short", case_index);
        failures++;
        break;
      end
      // resets in the load window, in a sweep and in the result hold
      if (done_cases == 0 && $test$plusargs("reset_test")) begin
        interrupted_dwell(ENTRIES / 2);
        interrupted_dwell(ENTRIES + 1500);
        interrupted_dwell(-1);
      end
      run_dwell(SWEEP_W'(sweeps), 1'b0, clocks);
      check_case(sweeps);
      if (done_cases == 0) begin
        first_clocks = clocks;
      end else if (clocks != first_clocks) begin
        $display("case %0d: %0d clocks, first case took %0d", case_index, clocks, first_clocks);
        failures++;
      end
      done_cases++;
    end
    $fclose(fd);
    $fclose(subspace_fd);

    // One more sweep on the last case gives the clocks of a step.
    path = subspace_path(work, sweeps + 1);
    if (!find_subspace(path, case_index)) begin
      $display("case %0d: no subspace data in %s", case_index, path);
      failures++;
    end
    run_dwell(SWEEP_W'(sweeps + 1), 1'b0, extra_clocks);
    check_case(sweeps + 1);
    step_clocks = (extra_clocks - first_clocks) / (N - 1);

    // The same case again, released as done rises, must give the same fields.
    for (int i = 0; i < N; i++) begin
      held_eig[i] = hw_eig[i];
    end
    run_dwell(SWEEP_W'(sweeps + 1), 1'b1, clocks);
    for (int i = 0; i < N; i++) begin
      if (hw_eig[i] !== held_eig[i]) begin
        $display("case %0d: eig[%0d] %0d with an early release, %0d before", case_index, i,
                 hw_eig[i], held_eig[i]);
        failures++;
      end
    end
    if (clocks != extra_clocks) begin
      $display("case %0d: %0d clocks with an early release, %0d before", case_index, clocks,
               extra_clocks);
      failures++;
    end

    $display("N = %0d, %0d sweeps, %0d cases", N, sweeps, done_cases);
    $display("clocks from start to done: %0d (%0d with one more sweep)", first_clocks,
             extra_clocks);
    $display("clocks per step: %0d, per sweep: %0d, load and hand-over: %0d", step_clocks,
             step_clocks * (N - 1), first_clocks - sweeps * (N - 1) * step_clocks);
    $display("worst eigenvalue error: %g of the largest (2^%0.1f), case %0d", worst_eig, log2_of(
             worst_eig), worst_eig_case);
    $display("worst |V^T V - I|: %g (2^%0.1f)", worst_orth, log2_of(worst_orth));
    $display("worst row sum of |V^T V - I|: %g (2^%0.1f)", worst_orth_norm, log2_of(
             worst_orth_norm));
    $display("worst trace error: %g of the largest eigenvalue (2^%0.1f)", worst_trace, log2_of(
             worst_trace));
    $display("worst projector error: %g (2^%0.1f)", worst_proj, log2_of(worst_proj));
    $display("worst subspace sin(theta) over its bound: %g (2^%0.1f), case %0d, r = %0d",
             worst_ratio, log2_of(worst_ratio), worst_ratio_case, worst_ratio_rank);
    $display("worst implied backward error: %g of the largest (2^%0.1f), case %0d, r = %0d",
             worst_backward, log2_of(worst_backward), worst_backward_case, worst_backward_rank);
    if (done_cases == 0 || done_cases < count) begin
      $display("only %0d of %0d cases read", done_cases, count);
      failures++;
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d check(s) failed", failures);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
