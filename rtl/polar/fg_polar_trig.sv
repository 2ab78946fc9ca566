// Cosine and sine of an angle in 0.01 degree, one CORDIC iteration a stage.
module fg_polar_trig
  import fg_pkg::*;
  import fg_polar_pkg::*;
#(
    parameter int unsigned OUT_W    = 20,
    parameter int unsigned OUT_FRAC = 18
) (
    input  logic                      clk_i,
    input  logic        [ANGLE_W-1:0] angle_i,
    output logic signed [  OUT_W-1:0] cos_o,
    output logic signed [  OUT_W-1:0] sin_o
);

  localparam int unsigned XY_W = TRIG_FRAC + 2;
  localparam int unsigned Z_W = ANGLE_W + ANGLE_FRAC;
  localparam int unsigned ROUND_DROP = TRIG_FRAC - OUT_FRAC;
  localparam logic [ANGLE_W-1:0] QUARTER = ANGLE_W'(9000);

  logic        [     1:0] quadrant_in      [TRIG_STAGES+1];
  logic signed [XY_W-1:0] x_in             [TRIG_STAGES+1];
  logic signed [XY_W-1:0] y_in             [TRIG_STAGES+1];
  logic signed [ Z_W-1:0] z_in             [TRIG_STAGES+1];

  // QUADRANT
  // The remainder lies in [0, 90) degrees, inside the CORDIC's range.
  logic        [     1:0] first_quadrant_q;
  logic signed [ Z_W-1:0] remainder_q;

  always_ff @(posedge clk_i) begin
    if (angle_i >= 3 * QUARTER) begin
      first_quadrant_q <= 2'd3;
      remainder_q      <= Z_W'(angle_i - 3 * QUARTER) <<< ANGLE_FRAC;
    end else if (angle_i >= 2 * QUARTER) begin
      first_quadrant_q <= 2'd2;
      remainder_q      <= Z_W'(angle_i - 2 * QUARTER) <<< ANGLE_FRAC;
    end else if (angle_i >= QUARTER) begin
      first_quadrant_q <= 2'd1;
      remainder_q      <= Z_W'(angle_i - QUARTER) <<< ANGLE_FRAC;
    end else begin
      first_quadrant_q <= 2'd0;
      remainder_q      <= Z_W'(angle_i) <<< ANGLE_FRAC;
    end
  end

  assign quadrant_in[0] = first_quadrant_q;
  assign x_in[0] = XY_W'(TRIG_START);
  assign y_in[0] = '0;
  assign z_in[0] = remainder_q;

  // ITERATIONS
  for (genvar stage = 0; stage < TRIG_STAGES; stage++) begin : g_stage
    logic        [     1:0] quadrant_q;
    logic signed [XY_W-1:0] x_q;
    logic signed [XY_W-1:0] y_q;
    logic signed [ Z_W-1:0] z_q;

    always_ff @(posedge clk_i) begin
      quadrant_q <= quadrant_in[stage];
      if (!z_in[stage][Z_W-1]) begin
        x_q <= x_in[stage] - (y_in[stage] >>> stage);
        y_q <= y_in[stage] + (x_in[stage] >>> stage);
        z_q <= z_in[stage] - Z_W'(ATAN[stage]);
      end else begin
        x_q <= x_in[stage] + (y_in[stage] >>> stage);
        y_q <= y_in[stage] - (x_in[stage] >>> stage);
        z_q <= z_in[stage] + Z_W'(ATAN[stage]);
      end
    end

    assign quadrant_in[stage+1] = quadrant_q;
    assign x_in[stage+1] = x_q;
    assign y_in[stage+1] = y_q;
    assign z_in[stage+1] = z_q;
  end

  // ROUNDING AND QUADRANT
  logic signed [ XY_W-1:0] x_round;
  logic signed [ XY_W-1:0] y_round;
  logic signed [OUT_W-1:0] c_value;
  logic signed [OUT_W-1:0] s_value;

  assign x_round = (x_in[TRIG_STAGES] + XY_W'(1 << (ROUND_DROP - 1))) >>> ROUND_DROP;
  assign y_round = (y_in[TRIG_STAGES] + XY_W'(1 << (ROUND_DROP - 1))) >>> ROUND_DROP;
  assign c_value = OUT_W'(x_round);
  assign s_value = OUT_W'(y_round);

  always_ff @(posedge clk_i) begin
    case (quadrant_in[TRIG_STAGES])
      2'd0: begin
        cos_o <= c_value;
        sin_o <= s_value;
      end
      2'd1: begin
        cos_o <= -s_value;
        sin_o <= c_value;
      end
      2'd2: begin
        cos_o <= -c_value;
        sin_o <= -s_value;
      end
      default: begin
        cos_o <= s_value;
        sin_o <= -c_value;
      end
    endcase
  end

  logic unused_bits;
  assign unused_bits = ^{z_in[TRIG_STAGES], x_round[XY_W-1:OUT_W], y_round[XY_W-1:OUT_W]};

endmodule
