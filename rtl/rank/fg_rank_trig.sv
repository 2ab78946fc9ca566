// Sequential CORDIC for the cosine and sine of the pointing angles.
module fg_rank_trig
  import fg_pkg::*;
  import fg_rank_trig_pkg::*;
#(
  parameter int unsigned K = 8
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      start_i,
  input  logic [K-1:0][ANGLE_W-1:0] alpha_i,  // held while running
  output logic [K-1:0][  VEC_W-1:0] cos_o,
  output logic [K-1:0][  VEC_W-1:0] sin_o
);

  localparam int unsigned XY_W = TRIG_XY_FRAC + 2;
  localparam int unsigned Z_W = TRIG_Z_FRAC + 15;
  localparam int unsigned ITER_W = $clog2(TRIG_ITERATIONS);
  localparam int unsigned ELEMENT_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned DROP = TRIG_XY_FRAC - VEC_FRAC;
  localparam int unsigned ROUND_W = XY_W - DROP + 1;
  localparam int unsigned QUARTER = FULL_CIRCLE / 4;
  localparam int unsigned SEGMENTS = 8;  // quarter turns below 2^16
  localparam logic signed [VEC_W-1:0] OUT_MAX = VEC_W'((1 << VEC_FRAC) - 1);

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    ROTATE,
    FINISH
  } state_e;

  // SEQUENCE
  state_e                 state_q;
  logic   [ELEMENT_W-1:0] element_q;
  logic   [   ITER_W-1:0] iter_q;
  logic                   half_q;  // 0 shifts, 1 adds
  logic                   round_q;  // 0 rounds, 1 writes
  logic                   last_element;

  assign last_element = element_q == ELEMENT_W'(K - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= IDLE;
      element_q <= '0;
      iter_q    <= '0;
      half_q    <= 1'b0;
      round_q   <= 1'b0;
    end else begin
      case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q   <= SETUP;
            element_q <= '0;
          end
        end
        SETUP: begin
          state_q <= ROTATE;
          iter_q  <= '0;
          half_q  <= 1'b0;
        end
        ROTATE: begin
          half_q <= !half_q;
          if (half_q) begin
            iter_q <= iter_q + 1'b1;
            if (iter_q == ITER_W'(TRIG_ITERATIONS - 1)) begin
              state_q <= FINISH;
              round_q <= 1'b0;
            end
          end
        end
        FINISH: begin
          round_q <= 1'b1;
          if (round_q) begin
            element_q <= element_q + 1'b1;
            state_q   <= last_element ? IDLE : SETUP;
          end
        end
      endcase
    end
  end

  // QUARTER-TURN REDUCTION
  logic [         ANGLE_W-1:0] alpha;
  logic [$clog2(SEGMENTS)-1:0] segment;
  logic [         ANGLE_W-1:0] rest;

  always_comb begin
    alpha = '0;
    for (int unsigned n = 0; n < K; n++) begin
      if (element_q == ELEMENT_W'(n)) begin
        alpha = alpha_i[n];
      end
    end
    segment = '0;
    for (int unsigned s = 1; s < SEGMENTS; s++) begin
      if (alpha >= ANGLE_W'(s * QUARTER)) begin
        segment = $clog2(SEGMENTS)'(s);
      end
    end
    rest = alpha - ANGLE_W'(segment * QUARTER);
  end

  // ROTATION
  logic [Z_W-1:0] atan;

  always_comb begin
    atan = '0;
    for (int unsigned i = 0; i < TRIG_ITERATIONS; i++) begin
      if (iter_q == ITER_W'(i)) begin
        atan = Z_W'(TRIG_ATAN[i]);
      end
    end
  end

  logic signed [XY_W-1:0] x_q;
  logic signed [XY_W-1:0] y_q;
  logic signed [ Z_W-1:0] z_q;
  logic        [     1:0] quadrant_q;
  logic signed [XY_W-1:0] x_shift_q;
  logic signed [XY_W-1:0] y_shift_q;
  logic        [ Z_W-1:0] atan_q;
  logic                   up_q;  // remaining angle is not negative

  always_ff @(posedge clk_i) begin
    if (state_q == SETUP) begin
      x_q        <= XY_W'(TRIG_START);
      y_q        <= '0;
      z_q        <= Z_W'(rest) <<< TRIG_Z_FRAC;
      quadrant_q <= segment[1:0];
    end else if (state_q == ROTATE && !half_q) begin
      x_shift_q <= x_q >>> iter_q;
      y_shift_q <= y_q >>> iter_q;
      atan_q    <= atan;
      up_q      <= !z_q[Z_W-1];
    end else if (state_q == ROTATE) begin
      if (up_q) begin
        x_q <= x_q - y_shift_q;
        y_q <= y_q + x_shift_q;
        z_q <= z_q - $signed(atan_q);
      end else begin
        x_q <= x_q + y_shift_q;
        y_q <= y_q - x_shift_q;
        z_q <= z_q + $signed(atan_q);
      end
    end
  end

  // ROUND, SATURATE AND UNFOLD THE QUADRANT
  logic signed [ROUND_W-1:0] x_round;
  logic signed [ROUND_W-1:0] y_round;
  logic signed [  VEC_W-1:0] c_q;
  logic signed [  VEC_W-1:0] s_q;
  logic signed [  VEC_W-1:0] c_out;
  logic signed [  VEC_W-1:0] s_out;

  assign x_round = (ROUND_W'(x_q >>> (DROP - 1)) + ROUND_W'(1)) >>> 1;
  assign y_round = (ROUND_W'(y_q >>> (DROP - 1)) + ROUND_W'(1)) >>> 1;

  always_ff @(posedge clk_i) begin
    if (state_q == FINISH && !round_q) begin
      c_q <= (x_round > ROUND_W'(OUT_MAX)) ? OUT_MAX : VEC_W'(x_round);
      s_q <= (y_round > ROUND_W'(OUT_MAX)) ? OUT_MAX : VEC_W'(y_round);
    end
  end

  always_comb begin
    case (quadrant_q)
      2'd0: begin
        c_out = c_q;
        s_out = s_q;
      end
      2'd1: begin
        c_out = -s_q;
        s_out = c_q;
      end
      2'd2: begin
        c_out = -c_q;
        s_out = -s_q;
      end
      default: begin
        c_out = s_q;
        s_out = -c_q;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FINISH && round_q) begin
      cos_o[element_q] <= c_out;
      sin_o[element_q] <= s_out;
    end
  end

endmodule
