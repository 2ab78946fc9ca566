// Element phase cosines and sines per grid point.
module fg_steer
  import fg_pkg::*;
  import fg_steer_table_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic           clk_i,
    input logic           rst_ni,
          fg_sub_if.dst   sub,
          fg_point_if.dst point,
          fg_steer_if.src steer
);

  localparam int unsigned K = N / 2;
  localparam int unsigned ROWS = K / 2 + 1;  // element directions up to 90 degrees
  localparam int unsigned ANGLE_LATENCY = 8;
  localparam int unsigned WIDE_LATENCY = 4;
  localparam int unsigned PHASE_LATENCY = 10;
  localparam int unsigned LATENCY = 1 + ANGLE_LATENCY + 3 * WIDE_LATENCY + 1 + PHASE_LATENCY;

  if (LATENCY != STEER_LATENCY) begin : g_latency_match
    $error("fg_steer: STEER_LATENCY does not match the pipeline");
  end
  localparam int unsigned TAG_W = 2 * ANGLE_W + META_W;
  localparam int unsigned FRAC = 30;
  localparam int unsigned TRIG_W = 32;
  localparam int unsigned TURN_W = 26;
  localparam int unsigned RADIUS_W = 35;  // below 16 wavelengths
  localparam int unsigned PLANE_W = 36;
  localparam int unsigned PROJ_W = PLANE_W + TRIG_W - FRAC;
  localparam logic signed [TRIG_W-1:0] ONE = TRIG_W'(1 << FRAC);

  logic                       valid_q;
  logic        [ ANGLE_W-1:0] az_q;
  logic        [ ANGLE_W-1:0] el_q;
  logic        [  META_W-1:0] meta_q;
  logic signed [  TRIG_W-1:0] az_cos;
  logic signed [  TRIG_W-1:0] az_sin;
  logic signed [  TRIG_W-1:0] el_cos;
  logic signed [  TRIG_W-1:0] unused_el_sin;
  logic signed [  TRIG_W-1:0] az_cos_late;
  logic signed [  TRIG_W-1:0] az_sin_late;
  logic signed [RADIUS_W+1:0] radius_full;
  logic signed [RADIUS_W-1:0] radius;
  logic signed [   PLANE_W:0] x_full;
  logic signed [   PLANE_W:0] y_full;
  logic signed [ PLANE_W-1:0] x;
  logic signed [ PLANE_W-1:0] y;
  logic signed [  PROJ_W-1:0] proj_cos      [ROWS];
  logic signed [  PROJ_W-1:0] proj_sin      [ROWS];
  logic        [  TURN_W-1:0] turn_q        [   K];
  logic        [ LATENCY-2:0] valid_pipe_q;
  logic        [   TAG_W-1:0] tag_late;
  logic        [         1:0] unused_radius;
  logic        [         1:0] unused_plane;

  // INPUT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= point.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    az_q   <= point.az;
    el_q   <= point.el;
    meta_q <= point.meta;
  end

  // ANGLES
  fg_steer_angle u_azimuth (
      .clk_i  (clk_i),
      .angle_i(az_q),
      .cos_o  (az_cos),
      .sin_o  (az_sin)
  );

  fg_steer_angle u_elevation (
      .clk_i  (clk_i),
      .angle_i(el_q),
      .cos_o  (el_cos),
      .sin_o  (unused_el_sin)
  );

  // PROJECTED RADIUS
  fg_spec_mul_wide #(
      .A_W (RHO_W + 1),
      .B_W (TRIG_W),
      .DROP(RHO_FRAC)
  ) u_radius (
      .clk_i(clk_i),
      .a_i  ({1'b0, sub.ctx.desc.rho}),
      .b_i  (el_cos),
      .p_o  (radius_full)
  );

  assign radius = radius_full[RADIUS_W-1:0];
  assign unused_radius = radius_full[RADIUS_W+1:RADIUS_W];

  fg_spec_delay #(
      .W    (2 * TRIG_W),
      .DEPTH(WIDE_LATENCY)
  ) u_azimuth_delay (
      .clk_i(clk_i),
      .d_i  ({az_cos, az_sin}),
      .q_o  ({az_cos_late, az_sin_late})
  );

  // PLANE COORDINATES
  fg_spec_mul_wide #(
      .A_W (RADIUS_W),
      .B_W (TRIG_W),
      .DROP(FRAC)
  ) u_x (
      .clk_i(clk_i),
      .a_i  (radius),
      .b_i  (az_cos_late),
      .p_o  (x_full)
  );

  fg_spec_mul_wide #(
      .A_W (RADIUS_W),
      .B_W (TRIG_W),
      .DROP(FRAC)
  ) u_y (
      .clk_i(clk_i),
      .a_i  (radius),
      .b_i  (az_sin_late),
      .p_o  (y_full)
  );

  assign x = x_full[PLANE_W-1:0];
  assign y = y_full[PLANE_W-1:0];
  assign unused_plane = {x_full[PLANE_W], y_full[PLANE_W]};

  // ELEMENT PROJECTIONS
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam logic signed [TRIG_W-1:0] ROW_COS = element_cos(N, row);
    localparam logic signed [TRIG_W-1:0] ROW_SIN = element_sin(N, row);

    if (ROW_COS == 0) begin : g_cos_zero
      assign proj_cos[row] = '0;
    end else if (ROW_COS == ONE) begin : g_cos_one
      logic signed [PLANE_W-1:0] x_late;

      fg_spec_delay #(
          .W    (PLANE_W),
          .DEPTH(WIDE_LATENCY)
      ) u_delay (
          .clk_i(clk_i),
          .d_i  (x),
          .q_o  (x_late)
      );

      assign proj_cos[row] = PROJ_W'(x_late);
    end else begin : g_cos
      fg_spec_mul_wide #(
          .A_W (PLANE_W),
          .B_W (TRIG_W),
          .DROP(FRAC)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (x),
          .b_i  (ROW_COS),
          .p_o  (proj_cos[row])
      );
    end

    if (ROW_SIN == 0) begin : g_sin_zero
      assign proj_sin[row] = '0;
    end else if (ROW_SIN == ONE) begin : g_sin_one
      logic signed [PLANE_W-1:0] y_late;

      fg_spec_delay #(
          .W    (PLANE_W),
          .DEPTH(WIDE_LATENCY)
      ) u_delay (
          .clk_i(clk_i),
          .d_i  (y),
          .q_o  (y_late)
      );

      assign proj_sin[row] = PROJ_W'(y_late);
    end else begin : g_sin
      fg_spec_mul_wide #(
          .A_W (PLANE_W),
          .B_W (TRIG_W),
          .DROP(FRAC)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (y),
          .b_i  (ROW_SIN),
          .p_o  (proj_sin[row])
      );
    end
  end

  // TURNS
  // Only the fraction of a turn sets the phase, so the sums keep FRAC bits and wrap.
  for (genvar element = 0; element < K; element++) begin : g_turn
    logic [FRAC-1:0] turn_sum;

    if (element <= K / 2) begin : g_near
      assign turn_sum = FRAC'(proj_sin[element]) + FRAC'(proj_cos[element]);
    end else begin : g_far
      assign turn_sum = FRAC'(proj_sin[K-element]) - FRAC'(proj_cos[K-element]);
    end

    always_ff @(posedge clk_i) begin
      turn_q[element] <= turn_sum[FRAC-1:FRAC-TURN_W];
    end

    logic unused_turn;
    assign unused_turn = ^turn_sum[FRAC-TURN_W-1:0];
  end

  // PHASES
  for (genvar element = 0; element < K; element++) begin : g_phase
    logic signed [VEC_W-1:0] cos_value;
    logic signed [VEC_W-1:0] sin_value;

    fg_steer_phase #(
        .TURN_W(TURN_W)
    ) u_phase (
        .clk_i (clk_i),
        .turn_i(turn_q[element]),
        .cos_o (cos_value),
        .sin_o (sin_value)
    );

    assign steer.c[element] = cos_value;
    assign steer.s[element] = sin_value;
  end

  // POINT TAG
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= (LATENCY - 1)'({valid_pipe_q, valid_q});
    end
  end

  fg_spec_delay #(
      .W    (TAG_W),
      .DEPTH(LATENCY - 1)
  ) u_tag_delay (
      .clk_i(clk_i),
      .d_i  ({az_q, el_q, meta_q}),
      .q_o  (tag_late)
  );

  assign steer.valid = valid_pipe_q[LATENCY-2];
  assign steer.az = tag_late[TAG_W-1-:ANGLE_W];
  assign steer.el = tag_late[META_W+:ANGLE_W];
  assign steer.meta = tag_late[META_W-1:0];

endmodule
