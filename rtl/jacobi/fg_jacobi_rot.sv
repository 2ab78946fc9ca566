// Pipelined CORDIC rotator with gain compensation, one pair per clock.
module fg_jacobi_rot
  import fg_pkg::*;
#(
  parameter int unsigned UNITS = 8,
  parameter int unsigned ITER = 28,
  parameter int unsigned GUARD = 4,
  parameter int unsigned TAG_W = 6,
  localparam int unsigned UNIT_W = (UNITS > 1) ? $clog2(UNITS) : 1,
  localparam int unsigned UNIT_SPAN = 1 << UNIT_W
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               valid_i,
  input  logic        [ TAG_W-1:0]           tag_i,
  input  logic        [UNIT_W-1:0]           unit_i,    // whose angle rotates this pair
  input  logic signed [ JAC_W-1:0]           x_i,
  input  logic signed [ JAC_W-1:0]           y_i,
  input  logic        [ UNITS-1:0][ITER-1:0] sigma_i,
  input  logic        [ UNITS-1:0]           bypass_i,
  output logic                               valid_o,
  output logic        [ TAG_W-1:0]           tag_o,
  output logic signed [ JAC_W-1:0]           x_o,       // x cos t - y sin t
  output logic signed [ JAC_W-1:0]           y_o        // x sin t + y cos t
);

  localparam int unsigned RW = JAC_W + 2 + GUARD;  // pair norm below 2^31, gain 1.65
  localparam int unsigned LO_W = 18;  // low slice of the rotated value
  localparam int unsigned HI_W = RW - LO_W;
  localparam int unsigned K_FRAC = 30;
  localparam int unsigned K_SPLIT = 15;
  localparam logic [K_SPLIT-1:0] GAIN_HI = 15'd19898;  // 0x26dd3b6a, inverse gain at 2^-30
  localparam logic [K_SPLIT-1:0] GAIN_LO = 15'd15210;
  localparam int unsigned SHIFT = K_FRAC + GUARD;
  localparam int unsigned PP_HI_W = HI_W + K_SPLIT + 1;
  localparam int unsigned PP_LO_W = ((LO_W + K_SPLIT > SHIFT) ? LO_W + K_SPLIT : SHIFT) + 1;
  localparam int unsigned SUM_HI_W = PP_HI_W + K_SPLIT + 1;
  localparam int unsigned SUM_LO_W = PP_LO_W + K_SPLIT;
  localparam int unsigned TOTAL_W = SUM_HI_W + 1;
  localparam int unsigned OUT_SHIFT = SHIFT - LO_W;
  localparam int unsigned SCALED_W = TOTAL_W - OUT_SHIFT;
  localparam logic [PP_LO_W-1:0] ROUND = PP_LO_W'(1) << (SHIFT - 1);
  localparam logic signed [JAC_W-1:0] MAX_WORD = {1'b0, {(JAC_W - 1) {1'b1}}};
  localparam logic signed [JAC_W-1:0] MIN_WORD = {1'b1, {(JAC_W - 1) {1'b0}}};

  initial begin
    assert (ITER >= 24)
    else $fatal(1, "fg_jacobi_rot: the gain constant assumes at least 24 iterations");
  end

  // Unit selects are padded to a power of two, so that no index runs past
  // the end of the broadcast.
  logic [UNIT_SPAN-1:0][ITER-1:0] sigma;
  logic [UNIT_SPAN-1:0] bypass;

  assign sigma  = (UNIT_SPAN * ITER)'(sigma_i);
  assign bypass = UNIT_SPAN'(bypass_i);

  // INPUT
  logic [ITER:0] valid_q;
  logic [TAG_W-1:0] tag_q[ITER+1];
  logic [UNIT_W-1:0] unit_q[ITER+1];
  logic signed [RW-1:0] x_q[ITER+1];
  logic signed [RW-1:0] y_q[ITER+1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0]  <= tag_i;
    unit_q[0] <= unit_i;
    x_q[0]    <= RW'(x_i) <<< GUARD;
    y_q[0]    <= RW'(y_i) <<< GUARD;
  end

  // MICRO-ROTATIONS
  for (genvar m = 0; m < ITER; m++) begin : g_stage
    logic turn;
    logic hold;
    logic signed [RW-1:0] x_scaled;
    logic signed [RW-1:0] y_scaled;
    logic signed [RW-1:0] x_shift;
    logic signed [RW-1:0] y_shift;
    logic x_carry;
    logic y_carry;

    assign turn = sigma[unit_q[m]][m];
    assign hold = bypass[unit_q[m]];
    assign x_scaled = x_q[m] >>> m;
    assign y_scaled = y_q[m] >>> m;
    assign x_shift = hold ? '0 : x_scaled;
    assign y_shift = hold ? '0 : y_scaled;

    // Round the shifted operands to nearest through the adders' carry input.
    // Truncation alone drifts the diagonal by several LSB per sweep.
    if (m > 0) begin : g_round
      assign x_carry = !hold && x_q[m][m-1];
      assign y_carry = !hold && y_q[m][m-1];
    end else begin : g_exact
      assign x_carry = 1'b0;
      assign y_carry = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q[m+1] <= 1'b0;
      end else begin
        valid_q[m+1] <= valid_q[m];
      end
    end

    always_ff @(posedge clk_i) begin
      if (turn) begin
        x_q[m+1] <= x_q[m] - y_shift - RW'(y_carry);
        y_q[m+1] <= y_q[m] + x_shift + RW'(x_carry);
      end else begin
        x_q[m+1] <= x_q[m] + y_shift + RW'(y_carry);
        y_q[m+1] <= y_q[m] - x_shift - RW'(x_carry);
      end
      tag_q[m+1]  <= tag_q[m];
      unit_q[m+1] <= unit_q[m];
    end
  end

  // GAIN COMPENSATION
  // The product r * K is formed from four partial products (first stage), two
  // partial sums (second stage) and one sum (third stage). A bypassed pair
  // multiplies by exactly one, so that a zero angle leaves the pair unchanged.
  logic bypass_last;
  logic [2:0] comp_valid_q;
  logic [TAG_W-1:0] comp_tag_q[3];
  logic signed [PP_HI_W-1:0] pp_hh_q[2];
  logic signed [PP_HI_W-1:0] pp_hl_q[2];
  logic [PP_LO_W-1:0] pp_lh_q[2];
  logic [PP_LO_W-1:0] pp_ll_q[2];
  logic signed [SUM_HI_W-1:0] sum_hi_q[2];
  logic [SUM_LO_W-1:0] sum_lo_q[2];
  logic signed [TOTAL_W-1:0] total_q[2];

  assign bypass_last = bypass[unit_q[ITER]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      comp_valid_q <= '0;
    end else begin
      comp_valid_q <= {comp_valid_q[1:0], valid_q[ITER]};
    end
  end

  always_ff @(posedge clk_i) begin
    comp_tag_q[0] <= tag_q[ITER];
    comp_tag_q[1] <= comp_tag_q[0];
    comp_tag_q[2] <= comp_tag_q[1];
  end

  logic signed [JAC_W-1:0] word[2];

  for (genvar c = 0; c < 2; c++) begin : g_comp
    logic signed [RW-1:0] rotated;
    logic signed [PP_HI_W-1:0] part_hi;
    logic [PP_LO_W-1:0] part_lo;
    logic signed [SCALED_W-1:0] scaled;

    assign rotated = (c == 0) ? x_q[ITER] : y_q[ITER];
    assign part_hi = PP_HI_W'($signed(rotated[RW-1:LO_W]));
    assign part_lo = PP_LO_W'(rotated[LO_W-1:0]);

    // partial products
    always_ff @(posedge clk_i) begin
      if (bypass_last) begin
        pp_hh_q[c] <= part_hi <<< K_SPLIT;
        pp_hl_q[c] <= '0;
        pp_lh_q[c] <= part_lo << K_SPLIT;
        pp_ll_q[c] <= ROUND;
      end else begin
        pp_hh_q[c] <= part_hi * $signed(PP_HI_W'(GAIN_HI));
        pp_hl_q[c] <= part_hi * $signed(PP_HI_W'(GAIN_LO));
        pp_lh_q[c] <= part_lo * PP_LO_W'(GAIN_HI);
        pp_ll_q[c] <= part_lo * PP_LO_W'(GAIN_LO) + ROUND;
      end
    end

    // partial sums
    always_ff @(posedge clk_i) begin
      sum_hi_q[c] <= (SUM_HI_W'(pp_hh_q[c]) <<< K_SPLIT) + SUM_HI_W'(pp_hl_q[c]);
      sum_lo_q[c] <= (SUM_LO_W'(pp_lh_q[c]) << K_SPLIT) + SUM_LO_W'(pp_ll_q[c]);
    end

    // sum, aligned to the low slice
    always_ff @(posedge clk_i) begin
      total_q[c] <= sum_hi_q[c] + $signed(TOTAL_W'(sum_lo_q[c][SUM_LO_W-1:LO_W]));
    end

    // rounding shift and saturation
    assign scaled = total_q[c][TOTAL_W-1:OUT_SHIFT];

    always_comb begin
      word[c] = JAC_W'(scaled);
      if (scaled > $signed(SCALED_W'(MAX_WORD))) begin
        word[c] = MAX_WORD;
      end else if (scaled < $signed(SCALED_W'(MIN_WORD))) begin
        word[c] = MIN_WORD;
      end
    end
  end

  assign x_o = word[0];
  assign y_o = word[1];
  assign valid_o = comp_valid_q[2];
  assign tag_o = comp_tag_q[2];

endmodule
