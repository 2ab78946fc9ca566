// Cosine and sine of a phase in turns, rounded to the steering format.
module fg_steer_phase
  import fg_pkg::*;
  import fg_steer_table_pkg::*;
#(
    parameter int unsigned TURN_W = 26  // fraction bits of the phase
) (
    input  logic                     clk_i,
    input  logic        [TURN_W-1:0] turn_i,
    output logic signed [ VEC_W-1:0] cos_o,
    output logic signed [ VEC_W-1:0] sin_o
);

  localparam int unsigned BIN_W = 7;
  localparam int unsigned OFFSET_W = TURN_W - 2 - BIN_W;  // offset inside a bin
  localparam int unsigned TABLE_W = 22;
  localparam int unsigned SUM_W = 26;  // 24 fraction bits
  localparam int unsigned SUM_FRAC = 24;
  localparam int unsigned ROUND_SHIFT = SUM_FRAC - VEC_FRAC;
  localparam logic signed [17:0] HALF_PI = 18'sd102944;  // pi/2, 16 fraction bits
  localparam int unsigned RAD_W = 20;  // bin offset in radians, 24 fraction bits
  localparam int unsigned LIN_W = 21;
  localparam int unsigned SQ_W = 16;
  localparam int unsigned CURVE_W = 16;
  localparam logic signed [SUM_W-1:0] VEC_LIMIT = SUM_W'((1 << (VEC_W - 1)) - 1);

  logic        [        1:0] quadrant_q;
  logic signed [ OFFSET_W:0] offset_q;
  logic        [TABLE_W-1:0] bin_cos_q;
  logic        [TABLE_W-1:0] bin_sin_q;
  logic signed [  RAD_W-1:0] radians;
  logic        [        1:0] radians_quadrant;
  logic        [TABLE_W-1:0] radians_cos;
  logic        [TABLE_W-1:0] radians_sin;
  logic signed [  LIN_W-1:0] lin_cos;
  logic signed [  LIN_W-1:0] lin_sin;
  logic signed [   SQ_W-1:0] square;
  logic        [        1:0] square_quadrant;
  logic        [TABLE_W-1:0] square_cos;
  logic        [TABLE_W-1:0] square_sin;
  logic signed [CURVE_W-1:0] curve_cos;
  logic signed [CURVE_W-1:0] curve_sin;
  logic signed [  LIN_W-1:0] lin_cos_late;
  logic signed [  LIN_W-1:0] lin_sin_late;
  logic        [        1:0] curve_quadrant;
  logic        [TABLE_W-1:0] curve_bin_cos;
  logic        [TABLE_W-1:0] curve_bin_sin;
  logic signed [  SUM_W-1:0] cos_sum_q;
  logic signed [  SUM_W-1:0] sin_sum_q;
  logic        [        1:0] sum_quadrant_q;
  logic signed [  SUM_W-1:0] cos_turn_q;
  logic signed [  SUM_W-1:0] sin_turn_q;
  logic signed [  SUM_W-1:0] cos_round;
  logic signed [  SUM_W-1:0] sin_round;

  // TABLE READ
  // The offset is taken from the bin centre, so it spans half a bin either way.
  always_ff @(posedge clk_i) begin
    quadrant_q <= turn_i[TURN_W-1:TURN_W-2];
    offset_q   <= (OFFSET_W + 1)'({1'b0, turn_i[OFFSET_W-1:0]}) - (OFFSET_W + 1)'(1 << (OFFSET_W - 1));
    bin_cos_q <= PHASE_COS[turn_i[TURN_W-3:OFFSET_W]];
    bin_sin_q <= PHASE_SIN[turn_i[TURN_W-3:OFFSET_W]];
  end

  // OFFSET IN RADIANS
  fg_spec_mul_wide #(
      .A_W (OFFSET_W + 1),
      .B_W (18),
      .DROP(16)
  ) u_radians (
      .clk_i(clk_i),
      .a_i  (offset_q),
      .b_i  (HALF_PI),
      .p_o  (radians)
  );

  fg_spec_delay #(
      .W    (2 + 2 * TABLE_W),
      .DEPTH(2)
  ) u_radians_delay (
      .clk_i(clk_i),
      .d_i  ({quadrant_q, bin_cos_q, bin_sin_q}),
      .q_o  ({radians_quadrant, radians_cos, radians_sin})
  );

  // FIRST ORDER TERMS
  fg_spec_mul_wide #(
      .A_W (RAD_W),
      .B_W (19),
      .DROP(18)
  ) u_lin_cos (
      .clk_i(clk_i),
      .a_i  (radians),
      .b_i  ({1'b0, radians_sin[TABLE_W-1:4]}),
      .p_o  (lin_cos)
  );

  fg_spec_mul_wide #(
      .A_W (RAD_W),
      .B_W (19),
      .DROP(18)
  ) u_lin_sin (
      .clk_i(clk_i),
      .a_i  (radians),
      .b_i  ({1'b0, radians_cos[TABLE_W-1:4]}),
      .p_o  (lin_sin)
  );

  fg_spec_mul_wide #(
      .A_W   (13),
      .B_W   (13),
      .DROP  (10),
      .SQUARE(1'b1)
  ) u_square (
      .clk_i(clk_i),
      .a_i  (radians[RAD_W-1:7]),
      .b_i  (radians[RAD_W-1:7]),
      .p_o  (square)
  );

  fg_spec_delay #(
      .W    (2 + 2 * TABLE_W),
      .DEPTH(2)
  ) u_square_delay (
      .clk_i(clk_i),
      .d_i  ({radians_quadrant, radians_cos, radians_sin}),
      .q_o  ({square_quadrant, square_cos, square_sin})
  );

  // SECOND ORDER TERMS
  fg_spec_mul_wide #(
      .A_W (SQ_W),
      .B_W (13),
      .DROP(13)
  ) u_curve_cos (
      .clk_i(clk_i),
      .a_i  (square),
      .b_i  ({1'b0, square_cos[TABLE_W-1:10]}),
      .p_o  (curve_cos)
  );

  fg_spec_mul_wide #(
      .A_W (SQ_W),
      .B_W (13),
      .DROP(13)
  ) u_curve_sin (
      .clk_i(clk_i),
      .a_i  (square),
      .b_i  ({1'b0, square_sin[TABLE_W-1:10]}),
      .p_o  (curve_sin)
  );

  fg_spec_delay #(
      .W    (2 + 2 * TABLE_W + 2 * LIN_W),
      .DEPTH(2)
  ) u_curve_delay (
      .clk_i(clk_i),
      .d_i  ({square_quadrant, square_cos, square_sin, lin_cos, lin_sin}),
      .q_o  ({curve_quadrant, curve_bin_cos, curve_bin_sin, lin_cos_late, lin_sin_late})
  );

  // TAYLOR SUM
  always_ff @(posedge clk_i) begin
    cos_sum_q <= (SUM_W'(curve_bin_cos) <<< 2) - SUM_W'(lin_cos_late) - SUM_W'(curve_cos);
    sin_sum_q <= (SUM_W'(curve_bin_sin) <<< 2) + SUM_W'(lin_sin_late) - SUM_W'(curve_sin);
    sum_quadrant_q <= curve_quadrant;
  end

  // QUADRANT
  always_ff @(posedge clk_i) begin
    unique case (sum_quadrant_q)
      2'd0: begin
        cos_turn_q <= cos_sum_q;
        sin_turn_q <= sin_sum_q;
      end
      2'd1: begin
        cos_turn_q <= -sin_sum_q;
        sin_turn_q <= cos_sum_q;
      end
      2'd2: begin
        cos_turn_q <= -cos_sum_q;
        sin_turn_q <= -sin_sum_q;
      end
      default: begin
        cos_turn_q <= sin_sum_q;
        sin_turn_q <= -cos_sum_q;
      end
    endcase
  end

  // ROUND AND SATURATE
  assign cos_round = (cos_turn_q + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
  assign sin_round = (sin_turn_q + SUM_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;

  always_ff @(posedge clk_i) begin
    if (cos_round > VEC_LIMIT) begin
      cos_o <= VEC_W'(VEC_LIMIT);
    end else if (cos_round < -VEC_LIMIT) begin
      cos_o <= -VEC_W'(VEC_LIMIT);
    end else begin
      cos_o <= VEC_W'(cos_round);
    end
    if (sin_round > VEC_LIMIT) begin
      sin_o <= VEC_W'(VEC_LIMIT);
    end else if (sin_round < -VEC_LIMIT) begin
      sin_o <= -VEC_W'(VEC_LIMIT);
    end else begin
      sin_o <= VEC_W'(sin_round);
    end
  end

endmodule
