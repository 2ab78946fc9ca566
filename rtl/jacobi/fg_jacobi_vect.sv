// Rotation angle of one pair by CORDIC vectoring, expanded to direction bits.
module fg_jacobi_vect
  import fg_pkg::*;
#(
  parameter int unsigned ITER_V = 28,  // vectoring iterations
  parameter int unsigned ITER_R = 28,  // direction bits for the rotators
  parameter int unsigned GUARD  = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic signed [JAC_W-1:0] a_pp_i,
  input logic signed [JAC_W-1:0] a_pq_i,
  input logic signed [JAC_W-1:0] a_qq_i,
  input logic begin_i,  // start vectoring the pair read two clocks before
  input logic angle_i,  // capture the angle, ITER_V clocks after begin_i
  output logic [ITER_R-1:0] sigma_o,  // 1 rotates by +atan(2^-m) at iteration m
  output logic bypass_o  // angle exactly zero
);

  localparam int unsigned THETA_W = 32;
  localparam int unsigned THETA_FRAC = 30;
  localparam int unsigned INDEX_W = $clog2(THETA_FRAC + 1);
  localparam int unsigned DIFF_W = JAC_W + 1;
  localparam int unsigned VW = DIFF_W + 2 + GUARD;  // doubled operand and CORDIC growth
  localparam logic signed [THETA_W-1:0] QUARTER_PI = 32'sh3243_f6a9;

  // Arctangent of 2^-m in radians, 30 fraction bits, rounded.
  function automatic logic signed [THETA_W-1:0] atan_step(input logic [INDEX_W-1:0] m);
    logic signed [THETA_W-1:0] value;
    unique case (m)
      0: value = 32'sh3243_f6a9;
      1: value = 32'sh1dac_6705;
      2: value = 32'sh0fad_bafd;
      3: value = 32'sh07f5_6ea7;
      4: value = 32'sh03fe_ab77;
      5: value = 32'sh01ff_d55c;
      6: value = 32'sh00ff_faab;
      7: value = 32'sh007f_ff55;
      8: value = 32'sh003f_ffeb;
      9: value = 32'sh001f_fffd;
      default: value = (int'(m) < THETA_FRAC) ? (32'sd1 <<< (THETA_FRAC - int'(m))) : 32'sd0;
    endcase
    return value;
  endfunction

  initial begin
    assert (ITER_V <= THETA_FRAC && ITER_R <= THETA_FRAC)
    else $fatal(1, "fg_jacobi_vect: more iterations than angle fraction bits");
  end

  // PAIR DIFFERENCE
  // The diagonal entries are registered here because the broadcast storage
  // registers leave too little of the clock for the 33-bit subtraction. The
  // block holds still until the first write-back of the step, so the
  // off-diagonal entry needs no matching stage.
  logic signed [JAC_W-1:0] a_pp_q;
  logic signed [JAC_W-1:0] a_qq_q;
  logic signed [DIFF_W-1:0] diff_q;
  logic signed [JAC_W-1:0] offdiag_q;
  logic offdiag_zero_q;
  logic diag_equal_q;

  always_ff @(posedge clk_i) begin
    a_pp_q         <= a_pp_i;
    a_qq_q         <= a_qq_i;
    diff_q         <= DIFF_W'(a_qq_q) - DIFF_W'(a_pp_q);
    offdiag_q      <= a_pq_i;
    offdiag_zero_q <= a_pq_i == '0;
    diag_equal_q   <= a_qq_q == a_pp_q;
  end

  // VECTORING
  // One iteration per clock on a single stage, because a unit needs one
  // angle per step. The vector (|a_qq - a_pp|, sign(a_qq - a_pp) 2 a_pq) lies
  // in the right half plane, so its angle is 2t with |2t| <= pi/2.
  localparam int unsigned COUNT_W = $clog2(ITER_V + 1);

  logic [COUNT_W-1:0] vect_count_q;
  logic signed [VW-1:0] x_q;
  logic signed [VW-1:0] y_q;
  logic signed [THETA_W-1:0] z_q;
  logic zero_q;
  logic equal_q;
  logic negative_q;
  logic signed [VW-1:0] x_shift;
  logic signed [VW-1:0] y_shift;

  assign x_shift = x_q >>> vect_count_q;
  assign y_shift = y_q >>> vect_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vect_count_q <= COUNT_W'(ITER_V);
    end else if (begin_i) begin
      vect_count_q <= '0;
    end else if (vect_count_q != COUNT_W'(ITER_V)) begin
      vect_count_q <= vect_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_i) begin
      if (diff_q < 0) begin
        x_q <= -(VW'(diff_q) <<< GUARD);
        y_q <= -(VW'(offdiag_q) <<< (GUARD + 1));
      end else begin
        x_q <= VW'(diff_q) <<< GUARD;
        y_q <= VW'(offdiag_q) <<< (GUARD + 1);
      end
      z_q        <= '0;
      zero_q     <= offdiag_zero_q;
      equal_q    <= diag_equal_q;
      negative_q <= offdiag_q < 0;
    end else if (vect_count_q != COUNT_W'(ITER_V)) begin
      if (y_q >= 0) begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + atan_step(INDEX_W'(vect_count_q));
      end else begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - atan_step(INDEX_W'(vect_count_q));
      end
    end
  end

  // ANGLE AND SPECIAL CASES
  logic signed [THETA_W-1:0] theta;

  always_comb begin
    if (zero_q) begin
      theta = '0;
    end else if (equal_q) begin
      theta = negative_q ? -QUARTER_PI : QUARTER_PI;
    end else begin
      theta = z_q >>> 1;
    end
  end

  // DIRECTION BITS
  // The residual also runs one iteration per clock. Bit m is driven straight
  // from the residual in the clock in which the first pair is in rotator
  // stage m, and from its stored copy for the rest of the step.
  localparam int unsigned TURN_W = $clog2(ITER_R + 1);

  logic [TURN_W-1:0] turn_count_q;
  logic signed [THETA_W-1:0] residual_q;
  logic [ITER_R-1:0] sigma_q;
  logic live_sigma;

  assign live_sigma = !residual_q[THETA_W-1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_count_q <= TURN_W'(ITER_R);
      residual_q   <= '0;
      sigma_q      <= '0;
      bypass_o     <= 1'b1;
    end else if (angle_i) begin
      turn_count_q <= '0;
      residual_q   <= theta;
      bypass_o     <= zero_q;
    end else if (turn_count_q != TURN_W'(ITER_R)) begin
      turn_count_q <= turn_count_q + 1'b1;
      for (int m = 0; m < ITER_R; m++) begin
        if (turn_count_q == TURN_W'(m)) begin
          sigma_q[m] <= live_sigma;
        end
      end
      if (live_sigma) begin
        residual_q <= residual_q - atan_step(INDEX_W'(turn_count_q));
      end else begin
        residual_q <= residual_q + atan_step(INDEX_W'(turn_count_q));
      end
    end
  end

  for (genvar m = 0; m < ITER_R; m++) begin : g_sigma
    assign sigma_o[m] = (turn_count_q == TURN_W'(m)) ? live_sigma : sigma_q[m];
  end

endmodule
