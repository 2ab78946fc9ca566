// Assertions on the Jacobi unit: fixed duration, handshake and read port.
module fg_jacobi_chk
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned LOAD_CLOCKS = N * (N + 1) / 2,
  parameter int unsigned STEP_CLOCKS = 114,
  parameter int unsigned V_FRAC = 30,
  localparam int unsigned IDX_W = $clog2(N)
) (
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input logic                                      start_i,
  input logic                                      ready_i,
  input logic                                      valid_i,
  input logic [SWEEP_W-1:0]                        sweeps_i,
  input logic                                      done_i,
  input logic                                      release_i,
  input logic                                      busy_i,
  input logic                                      rd_en_i,
  input logic [  IDX_W-1:0]                        rd_col_i,
  input logic [      N-1:0][EVEC_W-1:0]            rd_data_i,
  input logic [      N-1:0][     N-1:0][JAC_W-1:0] a_i,
  input logic [      N-1:0][     N-1:0][JAC_W-1:0] v_i
);

  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned DROP = V_FRAC - EVEC_FRAC;
  localparam int unsigned COUNT_W = 16;

  // One clock of history is enough. The two-clock $past of read_latency_a
  // reaches back only to the first clock of its own attempt, which is cut.
  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // EXPECTED DURATION
  logic running_q;
  logic [COUNT_W-1:0] elapsed_q;
  logic [COUNT_W-1:0] expected_q;
  int unsigned sweeps;

  always_comb begin
    sweeps = int'(sweeps_i);
    if (sweeps < 2) sweeps = 2;
    if (sweeps > 8) sweeps = 8;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      elapsed_q  <= '0;
      expected_q <= '0;
    end else if (start_i && ready_i) begin
      running_q  <= 1'b1;
      elapsed_q  <= '0;
      expected_q <= COUNT_W'(LOAD_CLOCKS + sweeps * (N - 1) * STEP_CLOCKS);
    end else if (running_q) begin
      elapsed_q <= elapsed_q + 1'b1;
      if (done_i) begin
        running_q <= 1'b0;
      end
    end
  end

  duration_a :
  assert property (@(posedge clk_i) disable iff (off) $rose(
      done_i
  ) |-> running_q && elapsed_q == expected_q)
  else
    $error(
        "fg_jacobi: done after %0d clocks, expected %0d", $sampled(elapsed_q), $sampled(expected_q)
    );

  no_early_done_a :
  assert property (@(posedge clk_i) disable iff (off) running_q && elapsed_q == expected_q |-> done_i);

  // HANDSHAKE
  start_when_ready_a :
  assert property (@(posedge clk_i) disable iff (off) start_i |-> ready_i);

  busy_a :
  assert property (@(posedge clk_i) disable iff (off) busy_i == !ready_i);

  done_not_ready_a :
  assert property (@(posedge clk_i) disable iff (off) done_i |-> !ready_i);

  done_held_a :
  assert property (@(posedge clk_i) disable iff (off) done_i && !release_i |=> done_i);

  release_a :
  assert property (@(posedge clk_i) disable iff (off) done_i && release_i |=> !done_i && ready_i);

  // The stream brings one entry per clock right after the start.
  load_window_a :
  assert property (@(posedge clk_i) disable iff (off)
    running_q && elapsed_q < COUNT_W'(LOAD_CLOCKS) |-> valid_i);

  no_stray_entry_a :
  assert property (@(posedge clk_i) disable iff (off)
    valid_i |-> running_q && elapsed_q < COUNT_W'(LOAD_CLOCKS));

  // HELD RESULTS
  results_stable_a :
  assert property (@(posedge clk_i) disable iff (off) done_i && $past(
      done_i
  ) |-> $stable(
      a_i
  ) && $stable(
      v_i
  ));

  for (genvar r = 0; r < N; r++) begin : g_sym_row
    for (genvar c = r + 1; c < N; c++) begin : g_sym_col
      symmetric_a :
      assert property (@(posedge clk_i) disable iff (off) done_i |-> a_i[r][c] == a_i[c][r]);
    end
  end

  // READ PORT
  logic [N-1:0][EVEC_W-1:0] row_rounded;

  for (genvar n = 0; n < N; n++) begin : g_round
    logic signed [JAC_W:0] sum;
    assign sum = $signed(
        {v_i[rd_col_i][n][JAC_W-1], v_i[rd_col_i][n]}
    ) + (JAC_W + 1)'(1 << (DROP - 1));
    assign row_rounded[n] = EVEC_W'(sum >>> DROP);
  end

  read_latency_a :
  assert property (@(posedge clk_i) disable iff (off)
    rd_en_i && done_i ##1 done_i |-> ##1 rd_data_i == $past(
      row_rounded, READ_LATENCY
  ));

  // COVERAGE
  release_at_done_c :
  cover property (@(posedge clk_i) disable iff (off) $rose(done_i) && release_i);

  back_to_back_c :
  cover property (@(posedge clk_i) disable iff (off) done_i && release_i ##1 start_i);

endmodule

bind fg_jacobi fg_jacobi_chk #(
    .N          (N),
    .LOAD_CLOCKS(LOAD_CLOCKS),
    .STEP_CLOCKS(STEP_CLOCKS),
    .V_FRAC     (V_FRAC)
) u_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (mat.start),
    .ready_i  (ready),
    .valid_i  (mat.valid),
    .sweeps_i (mat.ctx.desc.sweeps),
    .done_i   (done),
    .release_i(eigen.release_results),
    .busy_i   (stat.stage_a_busy),
    .rd_en_i  (eigen.rd_en),
    .rd_col_i (eigen.rd_col),
    .rd_data_i(eigen.rd_data),
    .a_i      (a_all),
    .v_i      (v_all)
);
