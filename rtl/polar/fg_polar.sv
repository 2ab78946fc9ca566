// Polarization state of each source from the pencil of its re-issued point.
module fg_polar
  import fg_pkg::*;
  import fg_polar_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic            clk_i,
    input logic            rst_ni,
          fg_sub_if.dst    sub,
          fg_pencil_if.dst pencil,
          fg_pol_if.src    pol
);

  // PIPELINE
  // Stage numbers count clocks from pencil.valid to the register that holds the value.
  localparam int unsigned LATENCY = 80;
  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned TRIG_LATENCY = TRIG_STAGES + 2;
  localparam int unsigned ST_IN = 1;
  localparam int unsigned ST_ROWS = ST_IN + MUL_LATENCY + 1;
  localparam int unsigned ST_VECTOR_IN = ST_ROWS + 1;
  localparam int unsigned ST_VECTOR_OUT = ST_VECTOR_IN + VECTOR_STAGES;
  localparam int unsigned ST_SPREAD = ST_VECTOR_OUT + MUL_LATENCY;
  localparam int unsigned ST_NULL = ST_SPREAD + 1;
  localparam int unsigned ST_SCALED = ST_NULL + MUL_LATENCY;
  localparam int unsigned ST_ALIGNED = ST_SCALED + 2;
  localparam int unsigned ST_OFFSET = ST_ALIGNED + 1;
  localparam int unsigned ST_MARKS = ST_OFFSET + 1;
  localparam int unsigned ST_WINDOW = ST_MARKS + 1;
  localparam int unsigned ST_RATIO = ST_WINDOW + 3;
  localparam int unsigned ST_NULL_NORM = ST_NULL + 2;
  localparam int unsigned ST_BACK = ST_NULL_NORM + MUL_LATENCY + 1;
  localparam int unsigned ST_ROTATED = ST_BACK + MUL_LATENCY + 1;
  localparam int unsigned ST_P = ST_ROTATED + MUL_LATENCY;
  localparam int unsigned ST_P_NORM = ST_P + 2;
  localparam int unsigned ST_TILT_IN = ST_P_NORM + 1;
  localparam int unsigned ST_TILT_OUT = ST_TILT_IN + TILT_STAGES;
  localparam int unsigned ST_ROUND = ST_TILT_OUT + 1;
  localparam int unsigned ST_FIELD = ST_ROUND + 1;
  localparam int unsigned ST_OUT = ST_FIELD + 1;

  if (ST_OUT != LATENCY) begin : g_latency_match
    $error("fg_polar: the pipeline does not take LATENCY clocks");
  end

  if ($bits(pol_state_t) != POL_W) begin : g_field_width
    $error("fg_polar: the polarization field is not POL_W bits");
  end

  // FORMATS
  localparam int unsigned IN_W = pencil.TERM_W;
  localparam int unsigned TERM_DROP = 9;
  localparam int unsigned TERM_W = IN_W - TERM_DROP;  // largest term below 2^26
  localparam int unsigned WORD_W = 27;  // per-dwell words, largest below 2^26
  localparam int unsigned ROW_DROP = 20;
  localparam int unsigned ROW_PROD_W = TERM_W + WORD_W - ROW_DROP;
  localparam int unsigned ROW_W = 36;  // whitened trace, difference and cross terms
  localparam int unsigned GUARD = 3;
  localparam int unsigned VECTOR_W = ROW_W + 1 + GUARD;
  localparam int unsigned GAIN_W = GAIN_INV_FRAC + 1;
  localparam int unsigned MU_W = 37;  // twice the whitened eigenvalues, and the null vector
  localparam int unsigned SCALE_W = 34;
  localparam int unsigned SCALED_W = MU_W;
  localparam int unsigned FIX_W = 66;  // eigenvalues with 62 fraction bits
  localparam int unsigned FIX_FRAC = 62;
  localparam int unsigned SHIFT_W = 9;  // signed alignment shift
  localparam int LIFT = 63;  // 62 fraction bits, 34 dropped by the scale, 1/2, 2^-32 whitening
  localparam int unsigned WINDOW_W = 32;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned NULL_W = TERM_W;
  localparam int unsigned BACK_PROD_W = NULL_W + WORD_W - ROW_DROP;
  localparam int unsigned X_W = 36;
  localparam int unsigned TRIG_W = 20;
  localparam int unsigned TRIG_DROP = 18;
  localparam int unsigned ROT_PROD_W = X_W + TRIG_W - TRIG_DROP;
  localparam int unsigned XR_W = 37;
  localparam int unsigned P_W = XR_W + TRIG_W - TRIG_DROP;
  localparam int unsigned TILT_W = 34;  // magnitude below 2^27 with 3 guard bits and the CORDIC gain
  localparam int unsigned Z_W = 28;
  localparam int unsigned CODE_W = MU_CODE_W;
  localparam logic [1:0] POL_PASS = 2'd3;  // search tag bits [15:14] of the polarization pass
  localparam logic signed [FIX_W:0] OFFSET = ((FIX_W + 1)'(1) <<< (FIX_FRAC + 1 - GUARD_SHIFT)) -
      ((FIX_W + 1)'(1) <<< (FIX_FRAC - 2 * GUARD_SHIFT));  // 2 eps - eps^2
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(18000);
  localparam logic signed [FIX_W+52:0] FIX_MAX = (FIX_W + 53)'({1'b0, {(FIX_W - 1) {1'b1}}});
  localparam logic signed [FIX_W+52:0] FIX_MIN = -FIX_MAX - 1;

  // Eigenvalue code of a value with 62 fraction bits: the ten bits below the leading one.
  function automatic logic [CODE_W-1:0] mu_code(input logic signed [FIX_W:0] value);
    logic [CODE_W-1:0] code;
    int position;
    if (value <= 0) begin
      code = '0;
    end else if (value >= ((FIX_W + 1)'(1) <<< 63)) begin
      code = '1;
    end else begin
      position = 62 - int'(leading_zeros(128'(value), 63));
      code = {6'(position + 1), 10'({value[62:0], 10'd0} >> position)};
    end
    return code;
  endfunction

  // PER-DWELL TERMS
  logic signed [8:0][WORD_W-1:0] coef;
  logic [4:0] coef_shift;
  logic signed [2:0][WORD_W-1:0] back;
  logic [32:0] scale;
  logic [7:0] scale_shift;
  logic [63:0] spread_floor;
  logic setup_ready;
  logic noise_form_q;
  logic [RATIO_W-1:0] ratio_q;
  logic [ANGLE_W-1:0] el_min_q;

  fg_polar_setup #(
      .N(N)
  ) u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (sub.start),
      .gcoef_i      (sub.gcoef),
      .recip_i      (sub.recip),
      .recip_shift_i(sub.recip_shift),
      .coef_o       (coef),
      .coef_shift_o (coef_shift),
      .back_o       (back),
      .scale_o      (scale),
      .scale_shift_o(scale_shift),
      .floor_o      (spread_floor),
      .ready_o      (setup_ready)
  );

  // Only the checker reads the ready flag.
  logic unused_ready;
  assign unused_ready = setup_ready;

  always_ff @(posedge clk_i) begin
    if (sub.start) begin
      noise_form_q <= sub.noise_form;
      ratio_q      <= sub.ctx.thresh.pol_ratio;
      el_min_q     <= sub.ctx.thresh.pol_el_min;
    end
  end

  // INPUT
  logic in_valid_q;
  logic signed [TERM_W-1:0] term_q[3];
  logic [pencil.SHIFT_W-1:0] term_shift_q;
  logic [ANGLE_W-1:0] az_q;
  logic [ANGLE_W-1:0] el_q;
  logic low_el_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pencil.valid && (pencil.meta[META_W-1-:2] == POL_PASS);
    end
  end

  // Only the pass bits of the search tag are read.
  logic unused_meta;
  assign unused_meta = ^pencil.meta[META_W-3:0];

  always_ff @(posedge clk_i) begin
    term_q[0]    <= TERM_W'(pencil.plus >>> TERM_DROP);
    term_q[1]    <= TERM_W'(pencil.minus >>> TERM_DROP);
    term_q[2]    <= TERM_W'(pencil.mixed >>> TERM_DROP);
    term_shift_q <= pencil.shift;
    az_q         <= pencil.az;
    el_q         <= pencil.el;
    low_el_q     <= (pencil.el < el_min_q) || (pencil.el == '0);
  end

  // Alignment of the scaled eigenvalues to 62 fraction bits, formed early beside the data.
  logic signed [SHIFT_W-1:0] lift_q;
  logic signed [SHIFT_W-1:0] lift_late;

  always_ff @(posedge clk_i) begin
    lift_q <= SHIFT_W'(LIFT) + SHIFT_W'(coef_shift) - SHIFT_W'(scale_shift) - SHIFT_W'(term_shift_q);
  end

  fg_spec_delay #(
      .W    (SHIFT_W),
      .DEPTH(ST_SCALED - ST_IN - 1)
  ) u_lift_delay (
      .clk_i(clk_i),
      .d_i  (lift_q),
      .q_o  (lift_late)
  );

  // WHITENING
  // Rows of M Q M^T with M = [[sqrt(det G0), 0], [-g01, g00]]: trace, difference of the
  // diagonal, twice the off-diagonal term.
  logic signed [ROW_PROD_W-1:0] row_prod[9];
  logic signed [ROW_W-1:0] row_q[3];

  for (genvar index = 0; index < 9; index++) begin : g_row_mul
    fg_spec_mul_wide #(
        .A_W   (TERM_W),
        .B_W   (WORD_W),
        .DROP  (ROW_DROP),
        .SQUARE(1'b0)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (term_q[index%3]),
        .b_i  (coef[index]),
        .p_o  (row_prod[index])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < 3; row++) begin
      row_q[row] <= ROW_W'(row_prod[3*row]) + ROW_W'(row_prod[3*row+1]) + ROW_W'(row_prod[3*row+2]);
    end
  end

  // SPREAD
  // The vectoring works on (|difference|, cross), whose length is the spread of M Q M^T.
  logic signed [VECTOR_W-1:0] vector_x_q;
  logic signed [VECTOR_W-1:0] vector_y_q;
  logic signed [VECTOR_W-1:0] vector_x;
  logic signed [Z_W-1:0] unused_vector_z;
  logic signed [MU_W-1:0] gain_in;
  logic signed [MU_W+GAIN_W-GAIN_INV_FRAC-1:0] spread_raw;
  logic signed [ROW_W-1:0] spread;
  logic signed [ROW_W-1:0] row_late[3];

  always_ff @(posedge clk_i) begin
    vector_x_q <= (row_q[1][ROW_W-1] ? -VECTOR_W'(row_q[1]) : VECTOR_W'(row_q[1])) <<< GUARD;
    vector_y_q <= VECTOR_W'(row_q[2]) <<< GUARD;
  end

  fg_polar_vector #(
      .XY_W  (VECTOR_W),
      .Z_W   (Z_W),
      .STAGES(VECTOR_STAGES),
      .ANGLE (1'b0)
  ) u_spread_vector (
      .clk_i(clk_i),
      .x_i  (vector_x_q),
      .y_i  (vector_y_q),
      .x_o  (vector_x),
      .z_o  (unused_vector_z)
  );

  assign gain_in = MU_W'(vector_x >>> GUARD);

  fg_spec_mul_wide #(
      .A_W   (MU_W),
      .B_W   (GAIN_W),
      .DROP  (GAIN_INV_FRAC),
      .SQUARE(1'b0)
  ) u_gain (
      .clk_i(clk_i),
      .a_i  (gain_in),
      .b_i  (GAIN_W'(GAIN_INV)),
      .p_o  (spread_raw)
  );

  assign spread = ROW_W'(spread_raw);

  logic unused_spread_top;
  assign unused_spread_top = ^spread_raw[MU_W+GAIN_W-GAIN_INV_FRAC-1:ROW_W];

  for (genvar row = 0; row < 3; row++) begin : g_row_delay
    fg_spec_delay #(
        .W    (ROW_W),
        .DEPTH(ST_SPREAD - ST_ROWS)
    ) u_delay (
        .clk_i(clk_i),
        .d_i  (row_q[row]),
        .q_o  (row_late[row])
    );
  end

  // EIGENVALUES AND NULL VECTOR
  // With d the difference, o the cross term and s the spread, the null vector is (o, -(d + s))
  // for d >= 0 and (d - s, o) otherwise, whichever keeps the larger length.
  logic signed [MU_W-1:0] mu_q  [2];
  logic signed [MU_W-1:0] null_q[2];

  always_ff @(posedge clk_i) begin
    mu_q[0] <= MU_W'(row_late[0]) - MU_W'(spread);
    mu_q[1] <= MU_W'(row_late[0]) + MU_W'(spread);
    if (!row_late[1][ROW_W-1]) begin
      null_q[0] <= MU_W'(row_late[2]);
      null_q[1] <= -(MU_W'(row_late[1]) + MU_W'(spread));
    end else begin
      null_q[0] <= MU_W'(row_late[1]) - MU_W'(spread);
      null_q[1] <= MU_W'(row_late[2]);
    end
  end

  // ABSOLUTE EIGENVALUES
  logic signed [SCALED_W-1:0] scaled[2];
  logic signed [FIX_W+52:0] lifted_q[2];
  logic signed [FIX_W-1:0] fixed_q[2];

  for (genvar index = 0; index < 2; index++) begin : g_scale_mul
    fg_spec_mul_wide #(
        .A_W   (MU_W),
        .B_W   (SCALE_W),
        .DROP  (SCALE_W),
        .SQUARE(1'b0)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (mu_q[index]),
        .b_i  (SCALE_W'({1'b0, scale})),
        .p_o  (scaled[index])
    );
  end

  // The lift lies within [-100, 80] for dwells with det G0 >= 1/16. A value that does not fit
  // 66 bits saturates.
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      if (!lift_late[SHIFT_W-1]) begin
        lifted_q[index] <= (FIX_W + 53)'(scaled[index]) <<< lift_late;
      end else begin
        lifted_q[index] <= (FIX_W + 53)'(scaled[index]) >>> (-lift_late);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      if (lifted_q[index] > FIX_MAX) begin
        fixed_q[index] <= FIX_W'(FIX_MAX);
      end else if (lifted_q[index] < FIX_MIN) begin
        fixed_q[index] <= FIX_W'(FIX_MIN);
      end else begin
        fixed_q[index] <= FIX_W'(lifted_q[index]);
      end
    end
  end

  // OFFSET AND MARKS
  logic signed [FIX_W:0] mu_fixed_q[2];
  logic signed [FIX_W:0] spread_fixed_q;
  logic spread_mark_q;
  logic mu1_positive_q;
  logic [6:0] window_shift_q;
  logic window_right_q;
  logic signed [FIX_W:0] mu_marks_q[2];
  logic [CODE_W-1:0] code_q[2];

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      mu_fixed_q[index] <= (FIX_W + 1)'(fixed_q[index]) - (noise_form_q ? '0 : OFFSET);
    end
    spread_fixed_q <= (FIX_W + 1)'(fixed_q[1]) - (FIX_W + 1)'(fixed_q[0]);
  end

  always_ff @(posedge clk_i) begin
    int position;
    position = int'(FIX_W) - 1 - int'(leading_zeros(128'(mu_fixed_q[1]), FIX_W));
    spread_mark_q <= spread_fixed_q < $signed({3'b000, spread_floor});
    mu1_positive_q <= mu_fixed_q[0] > 0;
    window_right_q <= position >= int'(WINDOW_W) - 1;
    window_shift_q <= (position >= int'(WINDOW_W) - 1) ? 7'(position - int'(WINDOW_W) + 1) :
        7'(int'(WINDOW_W) - 1 - position);
    mu_marks_q <= mu_fixed_q;
    for (int index = 0; index < 2; index++) begin
      code_q[index] <= mu_code(mu_fixed_q[index]);
    end
  end

  // RATIO MARK
  // Both eigenvalues are cut to the 32-bit window of mu2, so 2^16 mu1 is compared with
  // POL_RATIO mu2 to 2^-31 of mu2. A positive mu1 implies a positive mu2.
  logic [WINDOW_W-1:0] window_q[2];
  logic [WINDOW_W-1:0] mu1_window_q[2];
  logic [2:0] mu1_positive_late_q;
  logic [WINDOW_W+RATIO_W+1:0] ratio_product;
  logic ratio_mark_q;

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      if (window_right_q) begin
        window_q[index] <= WINDOW_W'(mu_marks_q[index] >>> window_shift_q);
      end else begin
        window_q[index] <= WINDOW_W'(mu_marks_q[index] <<< window_shift_q);
      end
    end
    mu1_window_q[0]     <= window_q[0];
    mu1_window_q[1]     <= mu1_window_q[0];
    mu1_positive_late_q <= {mu1_positive_late_q[1:0], mu1_positive_q};
  end

  fg_spec_mul #(
      .A_W(WINDOW_W + 1),
      .B_W(RATIO_W + 1)
  ) u_ratio (
      .clk_i(clk_i),
      .a_i  ({1'b0, window_q[1]}),
      .b_i  ({1'b0, ratio_q}),
      .p_o  (ratio_product)
  );

  always_ff @(posedge clk_i) begin
    ratio_mark_q <= mu1_positive_late_q[2] &&
        ((WINDOW_W + RATIO_W + 2)'({mu1_window_q[1], RATIO_W'(0)}) > ratio_product);
  end

  // NULL VECTOR SCALE
  logic [5:0] null_count_q;
  logic signed [MU_W-1:0] null_hold_q[2];
  logic signed [NULL_W-1:0] null_norm_q[2];

  always_ff @(posedge clk_i) begin
    logic [MU_W-2:0] mask;
    mask = '0;
    for (int index = 0; index < 2; index++) begin
      mask = mask | (null_q[index][MU_W-2:0] ^ {(MU_W - 1) {null_q[index][MU_W-1]}});
    end
    null_count_q <= 6'(leading_zeros(128'(mask), MU_W - 1));
    null_hold_q  <= null_q;
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      null_norm_q[index] <= NULL_W'((null_hold_q[index] <<< null_count_q) >>> (MU_W - NULL_W));
    end
  end

  // BACK MAPPING
  // x = M^T x' = (r x'0 - b x'1, a x'1), with (r, b, a) scaled alike.
  logic signed [BACK_PROD_W-1:0] back_prod[3];
  logic signed [X_W-1:0] x_q[2];

  fg_spec_mul_wide #(
      .A_W   (NULL_W),
      .B_W   (WORD_W),
      .DROP  (ROW_DROP),
      .SQUARE(1'b0)
  ) u_back_r (
      .clk_i(clk_i),
      .a_i  (null_norm_q[0]),
      .b_i  (back[0]),
      .p_o  (back_prod[0])
  );

  fg_spec_mul_wide #(
      .A_W   (NULL_W),
      .B_W   (WORD_W),
      .DROP  (ROW_DROP),
      .SQUARE(1'b0)
  ) u_back_b (
      .clk_i(clk_i),
      .a_i  (null_norm_q[1]),
      .b_i  (back[1]),
      .p_o  (back_prod[1])
  );

  fg_spec_mul_wide #(
      .A_W   (NULL_W),
      .B_W   (WORD_W),
      .DROP  (ROW_DROP),
      .SQUARE(1'b0)
  ) u_back_a (
      .clk_i(clk_i),
      .a_i  (null_norm_q[1]),
      .b_i  (back[2]),
      .p_o  (back_prod[2])
  );

  always_ff @(posedge clk_i) begin
    x_q[0] <= X_W'(back_prod[0]) - X_W'(back_prod[1]);
    x_q[1] <= X_W'(back_prod[2]);
  end

  // SINE AND COSINE
  logic [ANGLE_W-1:0] az_late;
  logic [ANGLE_W-1:0] el_late;
  logic signed [TRIG_W-1:0] az_cos;
  logic signed [TRIG_W-1:0] az_sin;
  logic signed [TRIG_W-1:0] unused_el_cos;
  logic signed [TRIG_W-1:0] el_sin;

  fg_spec_delay #(
      .W    (ANGLE_W),
      .DEPTH(ST_BACK - TRIG_LATENCY - ST_IN)
  ) u_az_delay (
      .clk_i(clk_i),
      .d_i  (az_q),
      .q_o  (az_late)
  );

  fg_spec_delay #(
      .W    (ANGLE_W),
      .DEPTH(ST_ROTATED - TRIG_LATENCY - ST_IN)
  ) u_el_delay (
      .clk_i(clk_i),
      .d_i  (el_q),
      .q_o  (el_late)
  );

  fg_polar_trig #(
      .OUT_W   (TRIG_W),
      .OUT_FRAC(TRIG_DROP)
  ) u_az_trig (
      .clk_i  (clk_i),
      .angle_i(az_late),
      .cos_o  (az_cos),
      .sin_o  (az_sin)
  );

  fg_polar_trig #(
      .OUT_W   (TRIG_W),
      .OUT_FRAC(TRIG_DROP)
  ) u_el_trig (
      .clk_i  (clk_i),
      .angle_i(el_late),
      .cos_o  (unused_el_cos),
      .sin_o  (el_sin)
  );

  // ROTATION BY -az
  // Radial and tangential parts of x: xr = cos x0 + sin x1, xt = cos x1 - sin x0.
  logic signed [ROT_PROD_W-1:0] rot_prod[4];
  logic signed [XR_W-1:0] radial_q;
  logic signed [XR_W-1:0] tangent_q;

  for (genvar index = 0; index < 4; index++) begin : g_rot_mul
    fg_spec_mul_wide #(
        .A_W   (X_W),
        .B_W   (TRIG_W),
        .DROP  (TRIG_DROP),
        .SQUARE(1'b0)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (x_q[index%2]),
        .b_i  ((index / 2 == 0) ? az_cos : az_sin),
        .p_o  (rot_prod[index])
    );
  end

  always_ff @(posedge clk_i) begin
    radial_q  <= XR_W'(rot_prod[0]) + XR_W'(rot_prod[3]);
    tangent_q <= XR_W'(rot_prod[1]) - XR_W'(rot_prod[2]);
  end

  // POLARIZATION VECTOR
  // p = (sin el xt, xr), which is Xi^-1 x times sin el.
  logic signed [P_W-1:0] p_horizontal;
  logic signed [XR_W-1:0] p_vertical;
  logic [5:0] p_count_q;
  logic signed [P_W-1:0] p_hold_q[2];
  logic signed [TERM_W-1:0] p_norm_q[2];
  logic signed [TILT_W-1:0] tilt_x_q;
  logic signed [TILT_W-1:0] tilt_y_q;

  fg_spec_mul_wide #(
      .A_W   (XR_W),
      .B_W   (TRIG_W),
      .DROP  (TRIG_DROP),
      .SQUARE(1'b0)
  ) u_el_mul (
      .clk_i(clk_i),
      .a_i  (tangent_q),
      .b_i  (el_sin),
      .p_o  (p_horizontal)
  );

  fg_spec_delay #(
      .W    (XR_W),
      .DEPTH(ST_P - ST_ROTATED)
  ) u_radial_delay (
      .clk_i(clk_i),
      .d_i  (radial_q),
      .q_o  (p_vertical)
  );

  always_ff @(posedge clk_i) begin
    logic [P_W-2:0] mask;
    mask = (p_horizontal[P_W-2:0] ^ {(P_W - 1) {p_horizontal[P_W-1]}}) |
        ((P_W - 1)'(p_vertical) ^ {(P_W - 1) {p_vertical[XR_W-1]}});
    p_count_q   <= 6'(leading_zeros(128'(mask), P_W - 1));
    p_hold_q[0] <= p_horizontal;
    p_hold_q[1] <= P_W'(p_vertical);
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < 2; index++) begin
      p_norm_q[index] <= TERM_W'((p_hold_q[index] <<< p_count_q) >>> (P_W - TERM_W));
    end
  end

  // A negative horizontal part turns the vector by 180 degrees, which leaves the tilt.
  always_ff @(posedge clk_i) begin
    if (p_norm_q[0][TERM_W-1]) begin
      tilt_x_q <= -(TILT_W'(p_norm_q[0]) <<< GUARD);
      tilt_y_q <= -(TILT_W'(p_norm_q[1]) <<< GUARD);
    end else begin
      tilt_x_q <= TILT_W'(p_norm_q[0]) <<< GUARD;
      tilt_y_q <= TILT_W'(p_norm_q[1]) <<< GUARD;
    end
  end

  // TILT
  logic signed [TILT_W-1:0] unused_tilt_x;
  logic signed [Z_W-1:0] tilt_angle;
  logic signed [ANGLE_W:0] tilt_round_q;

  fg_polar_vector #(
      .XY_W  (TILT_W),
      .Z_W   (Z_W),
      .STAGES(TILT_STAGES),
      .ANGLE (1'b1)
  ) u_tilt_vector (
      .clk_i(clk_i),
      .x_i  (tilt_x_q),
      .y_i  (tilt_y_q),
      .x_o  (unused_tilt_x),
      .z_o  (tilt_angle)
  );

  always_ff @(posedge clk_i) begin
    logic signed [Z_W-1:0] rounded;
    rounded = (tilt_angle + Z_W'(1 << (ANGLE_FRAC - 1))) >>> ANGLE_FRAC;
    if (rounded < 0) begin
      tilt_round_q <= (ANGLE_W + 1)'(rounded) + (ANGLE_W + 1)'(HALF_TURN);
    end else begin
      tilt_round_q <= (ANGLE_W + 1)'(rounded);
    end
  end

  // FIELD
  logic ratio_mark_late;
  logic spread_mark_late;
  logic low_el_late;
  logic [CODE_W-1:0] code_late[2];
  pol_state_t field_q;
  logic field_valid;

  fg_spec_delay #(
      .W    (1),
      .DEPTH(ST_ROUND - ST_RATIO)
  ) u_ratio_delay (
      .clk_i(clk_i),
      .d_i  (ratio_mark_q),
      .q_o  (ratio_mark_late)
  );

  fg_spec_delay #(
      .W    (1 + 2 * CODE_W),
      .DEPTH(ST_ROUND - ST_MARKS)
  ) u_code_delay (
      .clk_i(clk_i),
      .d_i  ({spread_mark_q, code_q[1], code_q[0]}),
      .q_o  ({spread_mark_late, code_late[1], code_late[0]})
  );

  fg_spec_delay #(
      .W    (1),
      .DEPTH(ST_ROUND - ST_IN)
  ) u_low_el_delay (
      .clk_i(clk_i),
      .d_i  (low_el_q),
      .q_o  (low_el_late)
  );

  always_ff @(posedge clk_i) begin
    logic [ANGLE_W-1:0] tilt;
    pol_state_t field;
    tilt = (tilt_round_q == (ANGLE_W + 1)'(HALF_TURN)) ? '0 : ANGLE_W'(tilt_round_q);
    field = '0;
    field.mu2 = code_late[1];
    field.mu1 = code_late[0];
    field.ratio_mark = ratio_mark_late;
    field.spread_mark = spread_mark_late;
    field.el_mark = low_el_late;
    field.tilt = (ratio_mark_late || spread_mark_late || low_el_late) ? '0 : tilt;
    field_q <= field;
  end

  fg_spec_strobe #(
      .DEPTH(ST_FIELD - ST_IN)
  ) u_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (in_valid_q),
      .q_o   (field_valid)
  );

  // OUTPUT
  logic pol_valid_q;
  logic [POL_W-1:0] pol_state_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pol_valid_q <= 1'b0;
    end else begin
      pol_valid_q <= field_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    pol_state_q <= field_q;
  end

  assign pol.valid = pol_valid_q;
  assign pol.state = pol_state_q;

endmodule
