// Eigenvalue ranking, source count and subspace banks.
module fg_rank
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  fg_eig_if.dst   eigen,
  fg_sub_if.src   sub,
  fg_cmpl_if.src  overrun
);

  localparam int unsigned K = N / 2;
  localparam int unsigned NN = N - 2 * M_MAX;  // noise eigenvalues of the count
  localparam int unsigned NC = N - M_MAX;  // noise eigenvalues of the source limit
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned COLUMN_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned COUNT_W = $clog2(N + 1);
  localparam int unsigned SUM_W = JAC_W + 5;
  localparam int unsigned SUM_LO_W = 19;
  localparam int unsigned SUM_HI_W = SUM_W - SUM_LO_W;
  localparam int unsigned RHS_W = SUM_W + THRESH_W + 1;
  localparam int unsigned LHS_W = RHS_W;
  localparam int unsigned FOLD_SPLIT = 9;
  localparam int unsigned FOLD_LO_W = EVEC_W + FOLD_SPLIT + 1;
  localparam int unsigned FOLD_HI_W = EVEC_W + VEC_W - FOLD_SPLIT;
  localparam int unsigned FOLD_W = EVEC_W + VEC_W;
  localparam int unsigned FOLD_DROP = EVEC_FRAC + VEC_FRAC - COL_FRAC;
  localparam int unsigned FOLD_ROUND_W = FOLD_W - FOLD_DROP + 2;
  localparam int unsigned TRIG_CLOCKS = K * (2 * fg_rank_trig_pkg::TRIG_ITERATIONS + 3);
  localparam int unsigned RECIP_CLOCKS = K + 76;
  localparam logic signed [COL_W-1:0] FOLD_MAX = COL_W'((1 << COL_FRAC) - 1);
  localparam logic signed [COL_W-1:0] FOLD_MIN = -FOLD_MAX;

  // Schedule, in clocks after the start
  localparam int unsigned SUM_AT = 3;
  localparam int unsigned FLOOR_AT = SUM_AT + N + 1;
  localparam int unsigned COUNT_AT = FLOOR_AT + 3;
  localparam int unsigned DECIDE_AT = COUNT_AT + N + 1;
  localparam int unsigned FOLD_AT = TRIG_CLOCKS;
  localparam int unsigned RELEASE_AT = FOLD_AT + 4 * K;
  localparam int unsigned FOLD_END = FOLD_AT + 4 * K + 8;
  localparam int unsigned RECIP_AT = TRIG_CLOCKS - 1;
  localparam int unsigned RECIP_END = RECIP_AT + RECIP_CLOCKS;
  localparam int unsigned HANDOFF_AT = ((FOLD_END > RECIP_END) ? FOLD_END : RECIP_END) + 1;
  localparam int unsigned DET_LOW_AT = HANDOFF_AT - 2;  // after the fold and det G0
  localparam int unsigned STEP_W = $clog2(HANDOFF_AT + 1);

  initial begin
    assert (COL_W == COL_FRAC + 1 && COL_FRAC <= EVEC_FRAC + VEC_FRAC)
    else $fatal(1, "fg_rank: the fold needs COL_W = COL_FRAC + 1 within the product");
    assert (DECIDE_AT + 2 < FOLD_AT)
    else $fatal(1, "fg_rank: the count does not finish before the fold");
    assert (NN > 0 && 2 * M_MAX <= N)
    else $fatal(1, "fg_rank: N = %0d leaves no noise eigenvalues for M_MAX = %0d", N, M_MAX);
  end

  // Signed compare of two wide values, split so that no carry chain spans both halves.
  function automatic logic wide_greater(input logic signed [RHS_W-1:0] a,
                                        input logic signed [RHS_W-1:0] b);
    localparam int unsigned HALF = RHS_W / 2;
    logic upper_greater;
    logic upper_equal;
    logic lower_greater;
    upper_greater = $signed(a[RHS_W-1:HALF]) > $signed(b[RHS_W-1:HALF]);
    upper_equal   = a[RHS_W-1:HALF] == b[RHS_W-1:HALF];
    lower_greater = a[HALF-1:0] > b[HALF-1:0];
    return upper_greater | (upper_equal & lower_greater);
  endfunction

  // SEQUENCE
  logic              start;
  logic              run_q;
  logic              seen_q;  // the held result was taken
  logic [STEP_W-1:0] step_q;

  assign start = eigen.done && !run_q && !seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      seen_q <= 1'b0;
      step_q <= '0;
    end else begin
      if (start) begin
        run_q  <= 1'b1;
        step_q <= '0;
      end else if (run_q) begin
        run_q  <= step_q != STEP_W'(HANDOFF_AT);
        step_q <= step_q + 1'b1;
      end
      if (start) begin
        seen_q <= 1'b1;
      end else if (!eigen.done) begin
        seen_q <= 1'b0;
      end
    end
  end

  logic sum_first;
  logic floor_now;
  logic count_first;
  logic decide_now;
  logic recip_start;
  logic release_now;
  logic det_low_now;
  logic handoff;

  assign sum_first   = run_q && step_q == STEP_W'(SUM_AT);
  assign floor_now   = run_q && step_q == STEP_W'(FLOOR_AT);
  assign count_first = run_q && step_q == STEP_W'(COUNT_AT);
  assign decide_now  = run_q && step_q == STEP_W'(DECIDE_AT);
  assign recip_start = run_q && step_q == STEP_W'(RECIP_AT);
  assign release_now = run_q && step_q == STEP_W'(RELEASE_AT);
  assign det_low_now = run_q && step_q == STEP_W'(DET_LOW_AT);
  assign handoff     = run_q && step_q == STEP_W'(HANDOFF_AT);

  // CAPTURE
  ctx_t                               ctx_q;
  logic        [EXP_W-1:0]            exponent_q;
  logic                               zero_q;
  logic signed [    N-1:0][JAC_W-1:0] eig_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      ctx_q      <= eigen.ctx;
      exponent_q <= eigen.exponent;
      zero_q     <= eigen.zero;
      eig_q      <= eigen.eig;
    end
  end

  // SORT BY COMPARISON COUNTS
  // lower_q[i][j], j < i: eigenvalue j goes ahead of eigenvalue i. Ties go to the
  // lower index, so the pair needs one comparator and eigenvalue i goes ahead of
  // j exactly when lower_q[i][j] is clear.
  logic        [N-1:0][    N-1:0] lower_q;
  logic        [N-1:0][    N-1:0] ahead;
  logic        [N-1:0][IDX_W-1:0] rank_q;
  logic        [N-1:0][IDX_W-1:0] order_q;  // original index of each rank
  logic signed [N-1:0][JAC_W-1:0] sorted_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        lower_q[i][j] <= (j < i) && $signed(eig_q[j]) >= $signed(eig_q[i]);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        if (j < i) begin
          ahead[i][j] = lower_q[i][j];
        end else if (j > i) begin
          ahead[i][j] = !lower_q[j][i];
        end else begin
          ahead[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      rank_q[i] <= IDX_W'($countones(ahead[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < N; r++) begin
      order_q[r]  <= '0;
      sorted_q[r] <= '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (rank_q[i] == IDX_W'(r)) begin
          order_q[r]  <= IDX_W'(i);
          sorted_q[r] <= eig_q[i];
        end
      end
    end
  end

  // NOISE SUMS, ONE EIGENVALUE PER CLOCK
  logic        [IDX_W-1:0]               sum_index;
  logic                                  summing;
  logic                                  sum_tail_q;
  logic signed [SUM_W-1:0]               sum_value;
  logic        [      1:0][SUM_LO_W-1:0] sum_lo_q;  // [0] count noise, [1] limit noise
  logic        [      1:0]               sum_carry_q;
  logic        [      1:0][SUM_HI_W-1:0] sum_hi_q;
  logic        [      1:0][   SUM_W-1:0] sum_add_q;
  logic        [      1:0]               sum_take;
  logic        [      1:0][  SUM_LO_W:0] sum_low;

  assign summing   = run_q && step_q >= STEP_W'(SUM_AT) && step_q < STEP_W'(SUM_AT + N);
  assign sum_index = IDX_W'(step_q - STEP_W'(SUM_AT));

  // Loops pick the entry, because N need not be a power of two.
  logic signed [JAC_W-1:0] sum_eig;
  logic        [IDX_W-1:0] sum_rank;

  always_comb begin
    sum_eig  = '0;
    sum_rank = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (sum_index == IDX_W'(i)) begin
        sum_eig  = eig_q[i];
        sum_rank = rank_q[i];
      end
    end
  end

  assign sum_value   = SUM_W'(sum_eig);
  assign sum_take[0] = sum_rank >= IDX_W'(N - NN);
  assign sum_take[1] = sum_rank >= IDX_W'(M_MAX);

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      sum_low[t] = (sum_first ? '0 : {1'b0, sum_lo_q[t]})
          + {1'b0, sum_take[t] ? sum_value[SUM_LO_W-1:0] : SUM_LO_W'(0)};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_tail_q <= sum_first;
    for (int unsigned t = 0; t < 2; t++) begin
      if (summing) begin
        sum_lo_q[t]    <= sum_low[t][SUM_LO_W-1:0];
        sum_carry_q[t] <= sum_low[t][SUM_LO_W];
        sum_add_q[t]   <= sum_take[t] ? sum_value : '0;
      end else begin
        sum_carry_q[t] <= 1'b0;
        sum_add_q[t]   <= '0;
      end
      sum_hi_q[t] <= (sum_tail_q ? '0 : sum_hi_q[t]) + sum_add_q[t][SUM_W-1:SUM_LO_W]
          + SUM_HI_W'(sum_carry_q[t]);
    end
  end

  // FLOORED NOISE SUMS TIMES THE THRESHOLD
  logic signed [ SUM_W-1:0] noise_q  [2];
  logic signed [ SUM_W-1:0] floor_sum[2];
  logic signed [ SUM_W-1:0] noise_sum[2];
  logic signed [ RHS_W-1:0] rhs_lo_q [2];
  logic signed [ RHS_W-1:0] rhs_hi_q [2];
  logic signed [ RHS_W-1:0] rhs_q    [2];
  logic signed [THRESH_W:0] thresh;

  assign floor_sum[0] = $signed(SUM_W'(ctx_q.thresh.noise_floor) * SUM_W'(NN));
  assign floor_sum[1] = $signed(SUM_W'(ctx_q.thresh.noise_floor) * SUM_W'(NC));
  assign noise_sum[0] = $signed({sum_hi_q[0], sum_lo_q[0]});
  assign noise_sum[1] = $signed({sum_hi_q[1], sum_lo_q[1]});
  assign thresh       = {1'b0, ctx_q.thresh.auto_thresh};

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < 2; t++) begin
      if (floor_now) begin
        noise_q[t] <= (noise_sum[t] > floor_sum[t]) ? noise_sum[t] : floor_sum[t];
      end
      rhs_lo_q[t] <= thresh * $signed({1'b0, noise_q[t][SUM_LO_W-1:0]});
      rhs_hi_q[t] <= thresh * $signed(noise_q[t][SUM_W-1:SUM_LO_W]);
      rhs_q[t]    <= (rhs_hi_q[t] <<< SUM_LO_W) + rhs_lo_q[t];
    end
  end

  // COUNTS
  // count_q[0] is q, count_q[1] counts against the noise of the source limit.
  logic                                 counting;
  logic                                 compare_q;
  logic        [IDX_W-1:0]              count_index;
  logic signed [JAC_W-1:0]              count_eig;
  logic signed [LHS_W-1:0]              lhs_q       [2];
  logic        [      1:0][COUNT_W-1:0] count_q;

  assign counting    = run_q && step_q >= STEP_W'(COUNT_AT) && step_q < STEP_W'(COUNT_AT + N);
  assign count_index = IDX_W'(step_q - STEP_W'(COUNT_AT));

  always_comb begin
    count_eig = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (count_index == IDX_W'(i)) begin
        count_eig = eig_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lhs_q[0] <= LHS_W'(count_eig) * LHS_W'(NN * 256);
    lhs_q[1] <= LHS_W'(count_eig) * LHS_W'(NC * 256);
    if (!rst_ni) begin
      compare_q <= 1'b0;
    end else begin
      compare_q <= counting;
    end
    for (int unsigned t = 0; t < 2; t++) begin
      if (count_first) begin
        count_q[t] <= '0;
      end else if (compare_q) begin
        count_q[t] <= count_q[t] + COUNT_W'(wide_greater(lhs_q[t], rhs_q[t]));
      end
    end
  end

  // SOURCE LIMIT AND SUBSPACE DIMENSION
  // The det G0 flag is known only after the fold has started, so a dwell
  // whose pointing angles give det G0 < 1/16 is cleared to limit 0 and r = 0
  // one clock before the handoff, together with its folded columns. The clear
  // is registered first because it fans out to every column register.
  logic               silent;  // zero or dead dwell
  logic               det_silent;  // det G0 low, valid at DET_LOW_AT
  logic               det_clear_q;
  logic               automatic_count;
  logic [COUNT_W-1:0] fixed_count;
  logic [COUNT_W-1:0] limit_count;
  logic [  DIM_W-1:0] sources_max_q;
  logic [  DIM_W-1:0] dim_q;
  logic               noise_form;

  assign silent          = zero_q || ctx_q.flags[FLAG_DEAD];
  assign automatic_count = ctx_q.desc.sources == '0;
  assign fixed_count     = COUNT_W'(ctx_q.desc.sources);
  assign limit_count     = ctx_q.thresh.count_rule ? count_q[1] : count_q[0];

  always_ff @(posedge clk_i) begin
    if (decide_now) begin
      if (silent) begin
        sources_max_q <= '0;
        dim_q         <= '0;
      end else if (automatic_count) begin
        sources_max_q <= DIM_W'((limit_count > COUNT_W'(M_MAX)) ? COUNT_W'(M_MAX) : limit_count);
        dim_q <= DIM_W'((count_q[0] > COUNT_W'(2 * M_MAX)) ? COUNT_W'(2 * M_MAX) : count_q[0]);
      end else begin
        sources_max_q <= DIM_W'(fixed_count);
        if (count_q[0] < fixed_count) begin
          dim_q <= DIM_W'(fixed_count);
        end else if (count_q[0] > 2 * fixed_count) begin
          dim_q <= DIM_W'(2 * fixed_count);
        end else begin
          dim_q <= DIM_W'(count_q[0]);
        end
      end
    end else if (det_clear_q) begin
      sources_max_q <= '0;
      dim_q         <= '0;
    end
  end

  assign noise_form = dim_q > DIM_W'(K);

  // COLUMN CHOICE
  // Column j holds rank j in the signal form and rank r + j in the noise form.
  logic [K-1:0]            column_used;
  logic [K-1:0][IDX_W-1:0] column_source;

  always_comb begin
    for (int unsigned j = 0; j < K; j++) begin
      logic [DIM_W:0] column_rank;
      column_rank = noise_form ? (DIM_W + 1)'(dim_q) + (DIM_W + 1)'(j) : (DIM_W + 1)'(j);
      if (noise_form) begin
        column_used[j] = column_rank < (DIM_W + 1)'(N);
      end else begin
        column_used[j] = column_rank < (DIM_W + 1)'(dim_q);
      end
      column_source[j] = '0;
      for (int unsigned r = 0; r < N; r++) begin
        if (column_used[j] && column_rank == (DIM_W + 1)'(r)) begin
          column_source[j] = order_q[r];
        end
      end
    end
  end

  // POINTING ANGLES
  logic [K-1:0][VEC_W-1:0] cos_value;
  logic [K-1:0][VEC_W-1:0] sin_value;

  fg_rank_trig #(
    .K(K)
  ) u_trig (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .start_i(start),
    .alpha_i(ctx_q.alpha[K-1:0]),
    .cos_o  (cos_value),
    .sin_o  (sin_value)
  );

  logic [            K-1:0][2:0][G_W-1:0] gcoef_value;
  logic                                   det_low;
  logic [      RECIP_W-1:0]               recip_value;
  logic [RECIP_SHIFT_W-1:0]               recip_shift_value;

  assign det_silent = ctx_q.flags[FLAG_DETG_LOW] || det_low;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      det_clear_q <= 1'b0;
    end else begin
      det_clear_q <= det_low_now && det_silent;
    end
  end

  fg_rank_recip #(
    .K(K)
  ) u_recip (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (recip_start),
    .cos_i        (cos_value),
    .sin_i        (sin_value),
    .gcoef_o      (gcoef_value),
    .det_low_o    (det_low),
    .recip_o      (recip_value),
    .recip_shift_o(recip_shift_value)
  );

  // EIGENVECTOR READS
  logic [  STEP_W-1:0] fold_step;
  logic                folding;
  logic [COLUMN_W-1:0] read_column;
  logic                read_used;
  logic [   IDX_W-1:0] read_source;

  assign fold_step = step_q - STEP_W'(FOLD_AT);
  assign folding = run_q && step_q >= STEP_W'(FOLD_AT) && step_q < STEP_W'(FOLD_AT + 4 * K);
  assign read_column = COLUMN_W'(fold_step >> 2);

  assign eigen.rd_en = folding && fold_step[1:0] == 2'd0;
  assign eigen.rd_col = read_source;
  assign eigen.release_results = release_now;

  always_comb begin
    read_used   = 1'b0;
    read_source = '0;
    for (int unsigned j = 0; j < K; j++) begin
      if (read_column == COLUMN_W'(j)) begin
        read_used   = column_used[j];
        read_source = column_source[j];
      end
    end
  end

  // register the read data
  localparam int unsigned READ_LATENCY = eigen.READ_LATENCY;

  initial begin
    assert (READ_LATENCY < 4)
    else $fatal(1, "fg_rank: a read must return within one column slot");
  end

  logic signed [N-1:0][EVEC_W-1:0] vector_q;
  logic                            vector_used_q;

  always_ff @(posedge clk_i) begin
    if (folding && fold_step[1:0] == 2'(READ_LATENCY)) begin
      vector_q      <= eigen.rd_data;
      vector_used_q <= read_used;
    end
  end

  // FOLD, ONE MULTIPLIER PER ELEMENT AND FOUR PRODUCTS PER COLUMN
  logic [  STEP_W-1:0]               product_step;
  logic                              product_issue;
  logic [COLUMN_W-1:0]               product_column;
  logic [         1:0]               product_part_q;
  logic [         2:0]               fold_valid_q;
  logic [         2:0][COLUMN_W-1:0] fold_column_q;
  logic [         2:0][         1:0] fold_part_q;
  logic [         2:0]               fold_used_q;

  assign product_step = fold_step - STEP_W'(3);
  assign product_issue = run_q && step_q >= STEP_W'(FOLD_AT + 3)
      && step_q < STEP_W'(FOLD_AT + 3 + 4 * K);
  assign product_column = COLUMN_W'(product_step >> 2);

  // The part index is registered a clock ahead to keep the step arithmetic off
  // the multiplier inputs.
  always_ff @(posedge clk_i) begin
    product_part_q <= 2'(step_q - STEP_W'(FOLD_AT + 2));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fold_valid_q <= '0;
    end else begin
      fold_valid_q <= {fold_valid_q[1:0], product_issue};
    end
    fold_column_q <= {fold_column_q[1:0], product_column};
    fold_part_q   <= {fold_part_q[1:0], product_part_q};
    fold_used_q   <= {fold_used_q[1:0], vector_used_q};
  end

  logic [K-1:0][COL_W-1:0] fold_value;

  for (genvar n = 0; n < K; n++) begin : g_fold
    logic signed [      EVEC_W-1:0] a;
    logic signed [       VEC_W-1:0] b;
    logic signed [   FOLD_LO_W-1:0] part_lo_q;
    logic signed [   FOLD_HI_W-1:0] part_hi_q;
    logic signed [      FOLD_W-1:0] product_q;
    logic signed [      FOLD_W-1:0] guarded_q;
    logic signed [FOLD_ROUND_W-1:0] rounded;

    assign a = product_part_q[1] ? vector_q[K+n] : vector_q[n];
    assign b = product_part_q[0] ? sin_value[n] : cos_value[n];

    always_ff @(posedge clk_i) begin
      part_lo_q <= a * $signed({1'b0, b[FOLD_SPLIT-1:0]});
      part_hi_q <= a * $signed(b[VEC_W-1:FOLD_SPLIT]);
      product_q <= (FOLD_W'(part_hi_q) <<< FOLD_SPLIT) + FOLD_W'(part_lo_q);
    end

    // The guard scale acts on the exact product, in a stage of its own.
    always_ff @(posedge clk_i) begin
      guarded_q <= product_q - (product_q >>> GUARD_SHIFT);
    end

    // round half up, then saturate
    assign rounded = (FOLD_ROUND_W'(guarded_q >>> (FOLD_DROP - 1)) + FOLD_ROUND_W'(1)) >>> 1;

    always_comb begin
      if (!fold_used_q[2]) begin
        fold_value[n] = '0;
      end else if (rounded > FOLD_ROUND_W'(FOLD_MAX)) begin
        fold_value[n] = FOLD_MAX;
      end else if (rounded < FOLD_ROUND_W'(FOLD_MIN)) begin
        fold_value[n] = FOLD_MIN;
      end else begin
        fold_value[n] = COL_W'(rounded);
      end
    end
  end

  // SUBSPACE BANKS
  logic active_q;
  logic spare;
  logic [1:0][K-1:0][K-1:0][3:0][COL_W-1:0] bank_col_q;  // registers, read in parallel
  logic [1:0][K-1:0][2:0][G_W-1:0] bank_gcoef_q;
  ctx_t [1:0] bank_ctx_q;
  logic [1:0][EXP_W-1:0] bank_exponent_q;
  logic [1:0][N-1:0][EIG_W-1:0] bank_eig_q;
  logic [1:0][DIM_W-1:0] bank_sources_max_q;
  logic [1:0][DIM_W-1:0] bank_dim_q;
  logic [1:0] bank_noise_form;
  logic [1:0][RECIP_W-1:0] bank_recip_q;
  logic [1:0][RECIP_SHIFT_W-1:0] bank_recip_shift_q;
  ctx_t result_ctx;

  assign spare = !active_q;

  always_ff @(posedge clk_i) begin
    if (fold_valid_q[2]) begin
      for (int unsigned n = 0; n < K; n++) begin
        bank_col_q[spare][fold_column_q[2]][n][fold_part_q[2]] <= fold_value[n];
      end
    end
    if (det_clear_q) begin
      bank_col_q[spare] <= '0;
    end
  end

  always_comb begin
    result_ctx = ctx_q;
    result_ctx.flags[FLAG_ZERO] = ctx_q.flags[FLAG_ZERO] | zero_q;
    result_ctx.flags[FLAG_NOISE_FORM] = ctx_q.flags[FLAG_NOISE_FORM] | noise_form;
    result_ctx.flags[FLAG_DETG_LOW] = ctx_q.flags[FLAG_DETG_LOW] | det_low;
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      bank_gcoef_q[spare]       <= gcoef_value;
      bank_ctx_q[spare]         <= result_ctx;
      bank_exponent_q[spare]    <= exponent_q;
      bank_eig_q[spare]         <= sorted_q;
      bank_sources_max_q[spare] <= sources_max_q;
      bank_dim_q[spare]         <= dim_q;
      bank_noise_form[spare]    <= noise_form;
      bank_recip_q[spare]       <= recip_value;
      bank_recip_shift_q[spare] <= recip_shift_value;
    end
  end

  // HANDOFF TO STAGE B
  logic sub_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      sub_start_q <= 1'b0;
    end else begin
      sub_start_q <= handoff && !sub.busy;
      if (handoff && !sub.busy) begin
        active_q <= spare;
      end
    end
  end

  assign sub.start       = sub_start_q;
  assign sub.ctx         = bank_ctx_q[active_q];
  assign sub.exponent    = bank_exponent_q[active_q];
  assign sub.eig         = bank_eig_q[active_q];
  assign sub.sources_max = bank_sources_max_q[active_q];
  assign sub.dim         = bank_dim_q[active_q];
  assign sub.noise_form  = bank_noise_form[active_q];
  assign sub.col         = bank_col_q[active_q];
  assign sub.gcoef       = bank_gcoef_q[active_q];
  assign sub.recip       = bank_recip_q[active_q];
  assign sub.recip_shift = bank_recip_shift_q[active_q];

  // OVERRUN COMPLETIONS
  logic overrun_now;

  assign overrun_now = handoff && sub.busy;

  fg_overrun_queue u_overrun (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (overrun_now),
    .ctx_i  (ctx_q),
    .overrun(overrun)
  );

endmodule
