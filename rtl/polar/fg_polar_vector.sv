// CORDIC vectoring of a right half-plane vector, one iteration a stage.
module fg_polar_vector
  import fg_polar_pkg::*;
#(
    parameter int unsigned XY_W   = 40,
    parameter int unsigned Z_W    = 28,
    parameter int unsigned STAGES = 22,
    parameter bit          ANGLE  = 1'b0  // accumulate the angle
) (
    input  logic                   clk_i,
    input  logic signed [XY_W-1:0] x_i,    // at least 0
    input  logic signed [XY_W-1:0] y_i,
    output logic signed [XY_W-1:0] x_o,    // magnitude times the CORDIC gain
    output logic signed [ Z_W-1:0] z_o     // atan(y/x) in 0.01 degree, ANGLE_FRAC fraction bits
);

  logic signed [XY_W-1:0] x_in [STAGES];
  logic signed [XY_W-1:0] y_in [STAGES];
  logic signed [ Z_W-1:0] z_in [STAGES];
  logic signed [XY_W-1:0] x_out[STAGES];
  logic signed [XY_W-1:0] y_out[STAGES];
  logic signed [ Z_W-1:0] z_out[STAGES];

  // ITERATIONS
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic signed [XY_W-1:0] x_q;
    logic signed [XY_W-1:0] y_q;
    logic signed [ Z_W-1:0] z_q;

    if (stage == 0) begin : g_first
      assign x_in[stage] = x_i;
      assign y_in[stage] = y_i;
      assign z_in[stage] = '0;
    end else begin : g_next
      assign x_in[stage] = x_out[stage-1];
      assign y_in[stage] = y_out[stage-1];
      assign z_in[stage] = z_out[stage-1];
    end

    always_ff @(posedge clk_i) begin
      if (!y_in[stage][XY_W-1]) begin
        x_q <= x_in[stage] + (y_in[stage] >>> stage);
        y_q <= y_in[stage] - (x_in[stage] >>> stage);
        z_q <= z_in[stage] + Z_W'(ATAN[stage]);
      end else begin
        x_q <= x_in[stage] - (y_in[stage] >>> stage);
        y_q <= y_in[stage] + (x_in[stage] >>> stage);
        z_q <= z_in[stage] - Z_W'(ATAN[stage]);
      end
    end

    assign x_out[stage] = x_q;
    assign y_out[stage] = y_q;
    assign z_out[stage] = z_q;
  end

  assign x_o = x_out[STAGES-1];

  // The angle registers are left for synthesis to remove when the angle is not used.
  if (ANGLE) begin : g_angle
    assign z_o = z_out[STAGES-1];
  end else begin : g_no_angle
    logic unused_z;
    assign unused_z = ^z_out[STAGES-1];
    assign z_o = '0;
  end

  logic unused_y;
  assign unused_y = ^y_out[STAGES-1];

endmodule
