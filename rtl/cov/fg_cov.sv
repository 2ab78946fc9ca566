// Upper-triangle covariance with two banks and block-floating output.
module fg_cov
  import fg_pkg::*;
#(
  parameter int unsigned N    = 16,
  parameter int unsigned MACS = 34
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  fg_vec_if.dst   vec,
  fg_ctx_if.dst   closed,
  fg_mat_if.src   mat,
  fg_cmpl_if.src  overrun,
  fg_export_if.src cov_export
);

  localparam int unsigned ENTRIES = N * (N + 1) / 2;
  localparam int unsigned PHASES = 4;  // clocks per snapshot interval
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES + 1);
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned PROD_W = 2 * Y_W;
  localparam int unsigned SPLIT = 9;  // low slice of the second operand
  localparam int unsigned PART_LO_W = Y_W + SPLIT + 1;
  localparam int unsigned PART_HI_W = 2 * Y_W - SPLIT;
  localparam int unsigned LO_W = 25;  // accumulator halves
  localparam int unsigned HI_W = ACC_W - LO_W;
  localparam int unsigned DIAG_W = ACC_W - 1;  // a diagonal sum is never negative
  localparam int unsigned LEVELS = $clog2(N);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned LEN_LO_W = 16;  // low slice of the signal floor
  localparam int unsigned FLOOR_PART_W = LEN_LO_W + LEN_W;

  // Clocks from the last beat to the last accumulator write, and to the decision.
  localparam int unsigned DRAIN = 7;
  localparam int unsigned DECIDE = DRAIN + 1 + LEVELS;

  initial begin
    assert (MACS * PHASES >= ENTRIES)
    else $fatal(1, "fg_cov: %0d MACs cannot cover %0d entries", MACS, ENTRIES);
  end

  // ENTRY MAP
  function automatic int unsigned entry_row(input int unsigned entry);
    int unsigned base;
    int unsigned row;
    base = 0;
    row  = 0;
    for (int unsigned r = 0; r + 1 < N; r++) begin
      if (row == r && entry >= base + N - r) begin
        base += N - r;
        row = r + 1;
      end
    end
    return (entry < ENTRIES) ? row : 0;
  endfunction

  function automatic int unsigned entry_col(input int unsigned entry);
    int unsigned base;
    int unsigned row;
    base = 0;
    row  = 0;
    for (int unsigned r = 0; r + 1 < N; r++) begin
      if (row == r && entry >= base + N - r) begin
        base += N - r;
        row = r + 1;
      end
    end
    return (entry < ENTRIES) ? entry - base + row : 0;
  endfunction

  function automatic int unsigned diag_entry(input int unsigned index);
    return index * N - index * (index - 1) / 2;
  endfunction

  // Split compare of two diagonal sums, each half narrower than a word add.
  function automatic logic diag_greater(input logic [DIAG_W-1:0] a, input logic [DIAG_W-1:0] b);
    logic upper_greater;
    logic upper_equal;
    logic lower_greater;
    upper_greater = a[DIAG_W-1:LO_W] > b[DIAG_W-1:LO_W];
    upper_equal   = a[DIAG_W-1:LO_W] == b[DIAG_W-1:LO_W];
    lower_greater = a[LO_W-1:0] > b[LO_W-1:0];
    return upper_greater | (upper_equal & lower_greater);
  endfunction

  // BEAT CAPTURE AND PHASE
  logic [      N-1:0][Y_W-1:0] y_q;
  logic                        beat_first_q;
  logic                        beat_bank_q;
  logic                        issue_q;
  logic [PHASE_W-1:0]          phase_q;

  always_ff @(posedge clk_i) begin
    if (vec.valid) begin
      y_q          <= vec.y;
      beat_first_q <= vec.first;
      beat_bank_q  <= vec.bank;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      phase_q <= '0;
    end else if (vec.valid) begin
      issue_q <= 1'b1;
      phase_q <= '0;
    end else if (issue_q) begin
      issue_q <= (phase_q != PHASE_W'(PHASES - 1));
      phase_q <= phase_q + 1'b1;
    end
  end

  // MAC CONTROL PIPELINE
  logic               mult_valid_q;
  logic [PHASE_W-1:0] mult_phase_q;
  logic               mult_first_q;
  logic               mult_bank_q;
  logic               prod_valid_q;
  logic [PHASE_W-1:0] prod_phase_q;
  logic               prod_first_q;
  logic               prod_bank_q;
  logic               low_valid_q;
  logic [PHASE_W-1:0] low_phase_q;
  logic               low_first_q;
  logic               low_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mult_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      low_valid_q  <= 1'b0;
    end else begin
      mult_valid_q <= issue_q;
      prod_valid_q <= mult_valid_q;
      low_valid_q  <= prod_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mult_phase_q <= phase_q;
    mult_first_q <= beat_first_q;
    mult_bank_q  <= beat_bank_q;
    prod_phase_q <= mult_phase_q;
    prod_first_q <= mult_first_q;
    prod_bank_q  <= mult_bank_q;
    low_phase_q  <= prod_phase_q;
    low_first_q  <= prod_first_q;
    low_bank_q   <= prod_bank_q;
  end

  // MAC ARRAY
  logic [1:0][MACS-1:0][PHASES-1:0][ACC_W-1:0] acc_word;

  for (genvar m = 0; m < MACS; m++) begin : g_mac
    logic signed [      Y_W-1:0] operand_a;
    logic signed [      Y_W-1:0] operand_b;
    logic signed [PART_LO_W-1:0] part_lo_q;
    logic signed [PART_HI_W-1:0] part_hi_q;
    logic signed [   PROD_W-1:0] prod_q;
    logic        [     LO_W-1:0] sum_lo;
    logic                        carry;
    logic                        carry_q;
    logic        [     HI_W-1:0] upper_q;
    logic        [     LO_W-1:0] lo_q      [2][PHASES];
    logic        [     HI_W-1:0] hi_q      [2][PHASES];

    // operand select
    always_comb begin
      operand_a = '0;
      operand_b = '0;
      for (int unsigned p = 0; p < PHASES; p++) begin
        if (phase_q == PHASE_W'(p) && m * PHASES + p < ENTRIES) begin
          operand_a = y_q[entry_row(m*PHASES+p)];
          operand_b = y_q[entry_col(m*PHASES+p)];
        end
      end
    end

    // multiply, two stages
    always_ff @(posedge clk_i) begin
      part_lo_q <= operand_a * $signed({1'b0, operand_b[SPLIT-1:0]});
      part_hi_q <= operand_a * $signed(operand_b[Y_W-1:SPLIT]);
      prod_q    <= (PROD_W'(part_hi_q) <<< SPLIT) + PROD_W'(part_lo_q);
    end

    // accumulate, low half then high half
    always_comb begin
      {carry, sum_lo} = (prod_first_q ? (LO_W + 1)'(0) : {1'b0, lo_q[prod_bank_q][prod_phase_q]})
          + {1'b0, prod_q[LO_W-1:0]};
    end

    always_ff @(posedge clk_i) begin
      if (prod_valid_q) begin
        lo_q[prod_bank_q][prod_phase_q] <= sum_lo;
      end
      carry_q <= carry;
      upper_q <= HI_W'($signed(prod_q[PROD_W-1:LO_W]));
    end

    always_ff @(posedge clk_i) begin
      if (low_valid_q) begin
        hi_q[low_bank_q][low_phase_q] <= (low_first_q ? HI_W'(0) : hi_q[low_bank_q][low_phase_q])
            + upper_q + HI_W'(carry_q);
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      for (genvar p = 0; p < PHASES; p++) begin : g_phase
        assign acc_word[b][m][p] = {hi_q[b][p], lo_q[b][p]};
      end
    end
  end

  // CLOSED DWELL CONTEXT
  ctx_t ctx_q;

  always_ff @(posedge clk_i) begin
    if (closed.valid) begin
      ctx_q <= closed.ctx;
    end
  end

  // HANDOFF SEQUENCE
  logic [DECIDE:1] close_q;
  logic            close_bank_q;
  logic            decide;
  logic            go_q;
  logic            go_late_q;
  logic            start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      close_q   <= '0;
      go_q      <= 1'b0;
      go_late_q <= 1'b0;
      start_q   <= 1'b0;
    end else begin
      close_q   <= {close_q[DECIDE-1:1], vec.valid & vec.last};
      go_q      <= decide & mat.ready;
      go_late_q <= go_q;
      start_q   <= go_late_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec.valid && vec.last) begin
      close_bank_q <= vec.bank;
    end
  end

  assign decide = close_q[DECIDE];

  // LARGEST DIAGONAL
  for (genvar level = 0; level <= LEVELS; level++) begin : g_tree
    logic [(LEAVES>>level)-1:0][DIAG_W-1:0] node;

    if (level == 0) begin : g_leaf
      always_comb begin
        node = '0;
        for (int unsigned i = 0; i < N; i++) begin
          node[i] = acc_word[close_bank_q][diag_entry(i)/PHASES][diag_entry(i)%PHASES][DIAG_W-1:0];
        end
      end
    end else begin : g_node
      always_ff @(posedge clk_i) begin
        for (int unsigned i = 0; i < (LEAVES >> level); i++) begin
          node[i] <= diag_greater(g_tree[level-1].node[2*i+1], g_tree[level-1].node[2*i]) ?
            g_tree[level-1].node[2*i+1] : g_tree[level-1].node[2*i];
        end
      end
    end
  end

  // SIGNAL FLOOR TIMES SNAPSHOTS
  logic [FLOOR_PART_W-1:0] floor_lo_q;
  logic [FLOOR_PART_W-1:0] floor_hi_q;
  logic [      DIAG_W-1:0] floor_prod_q;

  always_ff @(posedge clk_i) begin
    floor_lo_q <= ctx_q.thresh.signal_floor[LEN_LO_W-1:0] * ctx_q.desc.snapshots;
    floor_hi_q <= ctx_q.thresh.signal_floor[FLOOR_W-1:LEN_LO_W] * ctx_q.desc.snapshots;
    floor_prod_q <= {
      (DIAG_W - LEN_LO_W)'(floor_hi_q) + (DIAG_W - LEN_LO_W)'(floor_lo_q[FLOOR_PART_W-1:LEN_LO_W]),
      floor_lo_q[LEN_LO_W-1:0]
    };
  end

  // EXPONENT AND ZERO FLAG
  logic [DIAG_W-1:0] diag_max;
  logic [DIAG_W-1:0] diag_max_q;
  logic [ EXP_W-1:0] length;
  logic [ EXP_W-1:0] coarse_exp_q;
  logic [MANT_W-1:0] round_window;
  logic [ EXP_W-1:0] exp_q;
  logic              zero_q;

  assign diag_max = g_tree[LEVELS].node[0];

  always_comb begin
    length = '0;
    for (int unsigned bit_index = 0; bit_index < DIAG_W; bit_index++) begin
      if (diag_max[bit_index]) begin
        length = EXP_W'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      diag_max_q   <= diag_max;
      coarse_exp_q <= (length > EXP_W'(MANT_W - 1)) ? length - EXP_W'(MANT_W - 1) : '0;
      zero_q       <= diag_greater(floor_prod_q, diag_max);
    end
  end

  // Rounding carries the mantissa to 2^23 when every bit from the rounding bit to
  // the leading one is set, and the exponent then steps once more.
  assign round_window = MANT_W'({diag_max_q, 1'b0} >> coarse_exp_q);

  always_ff @(posedge clk_i) begin
    if (go_q) begin
      exp_q <= coarse_exp_q + EXP_W'(coarse_exp_q != '0 && &round_window);
    end
  end

  // MANTISSA STREAM
  logic                                 stream_q;
  logic                                 stream_last;
  logic        [ENTRY_W-1:0]            index_q;
  logic        [  IDX_W-1:0]            row_q;
  logic        [  IDX_W-1:0]            col_q;
  logic                                 read_valid_q;
  logic                                 read_last_q;
  logic        [PHASE_W-1:0]            read_phase_q;
  logic        [  IDX_W-1:0]            read_row_q;
  logic        [  IDX_W-1:0]            read_col_q;
  logic        [ PHASES-1:0][ACC_W-1:0] read_word;
  logic        [ PHASES-1:0][ACC_W-1:0] read_word_q;
  logic signed [  ACC_W-1:0]            read_entry;
  logic signed [   MANT_W:0]            shifted;
  logic                                 shift_valid_q;
  logic        [  IDX_W-1:0]            shift_row_q;
  logic        [  IDX_W-1:0]            shift_col_q;
  logic signed [ MANT_W-1:0]            shift_value_q;
  logic                                 shift_round_q;
  logic                                 out_valid_q;
  logic        [  IDX_W-1:0]            out_row_q;
  logic        [  IDX_W-1:0]            out_col_q;
  logic signed [ MANT_W-1:0]            out_value_q;

  assign stream_last = stream_q && (index_q == ENTRY_W'(ENTRIES - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      index_q  <= '0;
      row_q    <= '0;
      col_q    <= '0;
    end else if (decide && mat.ready) begin
      stream_q <= 1'b1;
      index_q  <= '0;
      row_q    <= '0;
      col_q    <= '0;
    end else if (stream_q) begin
      stream_q <= !stream_last;
      index_q  <= index_q + 1'b1;
      if (col_q == IDX_W'(N - 1)) begin
        row_q <= row_q + 1'b1;
        col_q <= row_q + 1'b1;
      end else begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  // read
  always_comb begin
    read_word = '0;
    for (int unsigned m = 0; m < MACS; m++) begin
      if (index_q[ENTRY_W-1:PHASE_W] == (ENTRY_W - PHASE_W)'(m)) begin
        read_word = acc_word[close_bank_q][m];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_word_q  <= read_word;
    read_phase_q <= index_q[PHASE_W-1:0];
    read_row_q   <= row_q;
    read_col_q   <= col_q;
  end

  // shift, keeping the rounding bit below the result
  assign read_entry = read_word_q[read_phase_q];
  assign shifted    = (MANT_W + 1)'($signed({read_entry, 1'b0}) >>> exp_q);

  always_ff @(posedge clk_i) begin
    shift_value_q <= shifted[MANT_W:1];
    shift_round_q <= shifted[0];
    shift_row_q   <= read_row_q;
    shift_col_q   <= read_col_q;
  end

  // round half up
  always_ff @(posedge clk_i) begin
    out_value_q <= shift_value_q + MANT_W'(shift_round_q);
    out_row_q   <= shift_row_q;
    out_col_q   <= shift_col_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_last_q   <= 1'b0;
      shift_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      read_valid_q  <= stream_q;
      read_last_q   <= stream_last;
      shift_valid_q <= read_valid_q;
      out_valid_q   <= shift_valid_q;
    end
  end

  // MATRIX PORT
  ctx_t             mat_ctx_q;
  logic [EXP_W-1:0] mat_exp_q;
  logic             mat_zero_q;

  always_ff @(posedge clk_i) begin
    if (go_late_q) begin
      mat_ctx_q  <= ctx_q;
      mat_exp_q  <= exp_q;
      mat_zero_q <= zero_q;
    end
  end

  assign mat.start    = start_q;
  assign mat.ctx      = mat_ctx_q;
  assign mat.exponent = mat_exp_q;
  assign mat.zero     = mat_zero_q;
  assign mat.valid    = out_valid_q;
  assign mat.row      = out_row_q;
  assign mat.col      = out_col_q;
  assign mat.value    = out_value_q;

  // EXPORT TAP
  // The tap only listens to the stream, so mat keeps its clocks. The header
  // fields are driven straight from the context, exponent and zero registers
  // and are valid only in the header_valid clock.
  logic              tap_valid_q;
  logic              tap_last_q;
  logic [ ACC_W-1:0] tap_entry_q;
  logic [FLAG_W-1:0] export_flags;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
      tap_last_q  <= 1'b0;
    end else begin
      tap_valid_q <= read_valid_q;
      tap_last_q  <= read_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tap_entry_q <= read_entry;
  end

  always_comb begin
    export_flags                 = '0;
    export_flags[FLAG_GAP]       = ctx_q.flags[FLAG_GAP];
    export_flags[FLAG_OVERRANGE] = ctx_q.flags[FLAG_OVERRANGE];
    export_flags[FLAG_TIME_LOAD] = ctx_q.flags[FLAG_TIME_LOAD];
    export_flags[FLAG_RATE]      = ctx_q.flags[FLAG_RATE];
    export_flags[FLAG_DEAD]      = ctx_q.flags[FLAG_DEAD];
    export_flags[FLAG_ZERO]      = ctx_q.flags[FLAG_ZERO] | zero_q;
  end

  assign cov_export.ahead         = close_q[DECIDE-1];
  assign cov_export.ahead_seq     = ctx_q.seq;
  assign cov_export.ahead_request = ctx_q.desc.cov_export;
  assign cov_export.take          = decide & mat.ready;
  assign cov_export.header_valid  = go_late_q;
  assign cov_export.seq           = ctx_q.seq;
  assign cov_export.dwell_id      = ctx_q.desc.dwell_id;
  assign cov_export.flags         = export_flags;
  assign cov_export.exponent      = exp_q;
  assign cov_export.snapshots     = ctx_q.desc.snapshots;
  assign cov_export.start_time    = ctx_q.desc.start_time;
  assign cov_export.end_time      = ctx_q.end_time;
  assign cov_export.entry_valid   = tap_valid_q;
  assign cov_export.entry         = tap_entry_q;
  assign cov_export.entry_last    = tap_last_q;

  // OVERRUN COMPLETIONS
  logic refuse;

  assign refuse = decide & ~mat.ready;

  fg_overrun_queue u_overrun (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (refuse),
    .ctx_i  (ctx_q),
    .overrun(overrun)
  );

endmodule
