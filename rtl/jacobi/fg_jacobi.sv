// Parallel cyclic Jacobi eigendecomposition.
module fg_jacobi
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic              clk_i,
  input logic              rst_ni,
        fg_mat_if.dst      mat,
        fg_eig_if.src      eigen,
        fg_stat_if.stage_a stat
);

  localparam int unsigned K = N / 2;
  localparam int unsigned SLOTS_W = $clog2(3 * N);
  localparam int unsigned ITER_V = JAC_ITER_V;
  localparam int unsigned ITER_R = JAC_ITER_R;
  localparam int unsigned V_FRAC = JAC_V_FRAC;
  localparam int unsigned LOAD_CLOCKS = N * (N + 1) / 2;

  // STEP TIMING
  // A pair issued at step clock s is readable again at s + READBACK. The
  // second pass waits for both columns of its first block, and the
  // eigenvector slots fill the gap between the passes.
  localparam int unsigned READBACK = ITER_R + 5;
  localparam int unsigned BEGIN_AT = 2;  // diagonal entries, then their difference
  localparam int unsigned ANGLE_AT = BEGIN_AT + 1 + ITER_V;
  localparam int unsigned SECOND_AT = (READBACK + 1 > 2 * N) ? ANGLE_AT + READBACK + 1 : ANGLE_AT + 2 * N;
  localparam int unsigned STEP_CLOCKS = SECOND_AT + N + READBACK;

  // Position that moves into position x after every step. Applied N - 1
  // times it is the identity, and the pairs (2k, 2k + 1) of the positions it
  // produces follow the round-robin grouping of the reference.
  function automatic int unsigned source_of(input int unsigned x);
    int unsigned source;
    if (x == 0) begin
      source = 0;
    end else if (x == 1) begin
      source = (N > 2) ? 3 : 1;
    end else if (x == N - 1) begin
      source = N - 2;
    end else if (x % 2 == 1) begin
      source = x + 2;
    end else if (x == 2) begin
      source = 1;
    end else begin
      source = x - 2;
    end
    return source;
  endfunction

  initial begin
    assert (N >= 4 && N % 2 == 0 && N <= N_MAX)
    else $fatal(1, "fg_jacobi: unsupported N = %0d", N);
  end

  // CONTROL
  logic start;
  logic ready;
  logic load;
  logic vect_begin;
  logic angle;
  logic issue;
  logic [SLOTS_W-1:0] slot;
  logic permute;
  logic done;

  assign start = mat.start && ready;

  fg_jacobi_ctrl #(
      .N          (N),
      .LOAD_CLOCKS(LOAD_CLOCKS),
      .BEGIN_AT   (BEGIN_AT),
      .ANGLE_AT   (ANGLE_AT),
      .SECOND_AT  (SECOND_AT),
      .STEP_CLOCKS(STEP_CLOCKS)
  ) u_ctrl (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start),
      .sweeps_i (mat.ctx.desc.sweeps),
      .release_i(eigen.release_results),
      .ready_o  (ready),
      .load_o   (load),
      .begin_o  (vect_begin),
      .angle_o  (angle),
      .issue_o  (issue),
      .slot_o   (slot),
      .permute_o(permute),
      .done_o   (done)
  );

  assign mat.ready = ready;
  assign stat.stage_a_busy = !ready;
  assign eigen.done = done;

  // DWELL CONTEXT
  ctx_t ctx_q;
  logic [EXP_W-1:0] exponent_q;
  logic zero_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_q      <= '0;
      exponent_q <= '0;
      zero_q     <= 1'b0;
    end else if (start) begin
      ctx_q      <= mat.ctx;
      exponent_q <= mat.exponent;
      zero_q     <= mat.zero;
    end
  end

  assign eigen.ctx = ctx_q;
  assign eigen.exponent = exponent_q;
  assign eigen.zero = zero_q;

  // ROTATION UNITS
  logic [K-1:0][ITER_R-1:0] sigma;
  logic [K-1:0] bypass;
  logic [N-1:0][N-1:0][JAC_W-1:0] a_all;
  logic [N-1:0][N-1:0][JAC_W-1:0] v_all;
  logic [N-1:0][N-1:0][JAC_W-1:0] a_next;
  logic [N-1:0][N-1:0][JAC_W-1:0] v_next;

  // exchange by register assignment
  for (genvar x = 0; x < N; x++) begin : g_exchange
    for (genvar y = 0; y < N; y++) begin : g_entry
      assign a_next[x][y] = a_all[source_of(x)][source_of(y)];
    end
    assign v_next[x] = v_all[source_of(x)];
  end

  for (genvar i = 0; i < K; i++) begin : g_unit
    logic [1:0][N-1:0][JAC_W-1:0] a_rows;
    logic [1:0][N-1:0][JAC_W-1:0] v_rows;

    fg_jacobi_unit #(
        .N     (N),
        .INDEX (i),
        .ITER_V(ITER_V),
        .ITER_R(ITER_R),
        .V_FRAC(V_FRAC)
    ) u_unit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (start),
        .load_i       (load),
        .entry_valid_i(mat.valid),
        .entry_row_i  (mat.row),
        .entry_col_i  (mat.col),
        .entry_value_i(mat.value),
        .begin_i      (vect_begin),
        .angle_i      (angle),
        .issue_i      (issue),
        .slot_i       (slot),
        .permute_i    (permute),
        .permute_a_i  ({a_next[2*i+1], a_next[2*i]}),
        .permute_v_i  ({v_next[2*i+1], v_next[2*i]}),
        .sigma_i      (sigma),
        .bypass_i     (bypass),
        .sigma_o      (sigma[i]),
        .bypass_o     (bypass[i]),
        .a_o          (a_rows),
        .v_o          (v_rows)
    );

    assign a_all[2*i]   = a_rows[0];
    assign a_all[2*i+1] = a_rows[1];
    assign v_all[2*i]   = v_rows[0];
    assign v_all[2*i+1] = v_rows[1];
  end

  // EIGENVALUES
  for (genvar i = 0; i < N; i++) begin : g_eig
    assign eigen.eig[i] = done ? a_all[i][i] : '0;
  end

  // EIGENVECTOR READ PORT
  // Row i of the eigenvector storage is the eigenvector of a_ii, rounded
  // half up from V_FRAC to EVEC_FRAC fraction bits.
  localparam int unsigned DROP = V_FRAC - EVEC_FRAC;
  localparam logic signed [JAC_W-1:0] EVEC_MAX = JAC_W'((1 << (EVEC_W - 1)) - 1);
  localparam logic signed [JAC_W-1:0] EVEC_MIN = -JAC_W'(1 << (EVEC_W - 1));

  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned SPAN = 1 << IDX_W;

  logic [SPAN-1:0][N-1:0][JAC_W-1:0] v_span;  // padded for the column select
  logic [N-1:0][JAC_W-1:0] read_row_q;

  assign v_span = (SPAN * N * JAC_W)'(v_all);

  logic [N-1:0][EVEC_W-1:0] read_data_q;
  logic read_stage_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_stage_q <= 1'b0;
    end else begin
      read_stage_q <= eigen.rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (eigen.rd_en) begin
      read_row_q <= v_span[eigen.rd_col];
    end
  end

  for (genvar n = 0; n < N; n++) begin : g_read
    logic signed [JAC_W-1:0] rounded;

    assign rounded = ($signed(read_row_q[n]) + JAC_W'(1 << (DROP - 1))) >>> DROP;

    always_ff @(posedge clk_i) begin
      if (read_stage_q) begin
        if (rounded > EVEC_MAX) begin
          read_data_q[n] <= EVEC_W'(EVEC_MAX);
        end else if (rounded < EVEC_MIN) begin
          read_data_q[n] <= EVEC_W'(EVEC_MIN);
        end else begin
          read_data_q[n] <= EVEC_W'(rounded);
        end
      end
    end
  end

  assign eigen.rd_data = read_data_q;

endmodule
