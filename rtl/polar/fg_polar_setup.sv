// Whitening factor, pencil scale and spread floor of a dwell, from its pointing terms.
module fg_polar_setup
  import fg_pkg::*;
#(
    parameter int unsigned N = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [N/2-1:0][2:0][G_W-1:0] gcoef_i,  // [element][cos^2, cos sin, sin^2]
    input logic [RECIP_W-1:0] recip_i,
    input logic [RECIP_SHIFT_W-1:0] recip_shift_i,
    output logic signed [8:0][26:0] coef_o,  // whitening coefficients
    output logic [4:0] coef_shift_o,
    output logic signed [2:0][26:0] back_o,  // r, b, a of the back-mapping
    output logic [32:0] scale_o,  // 1/(g00 det G0) = scale * 2^-scale_shift
    output logic [7:0] scale_shift_o,
    output logic [63:0] floor_o,  // spread floor, 62 fraction bits
    output logic ready_o
);

  localparam int unsigned K = N / 2;
  localparam int unsigned SUM_W = G_W + $clog2(K) + 1;  // sums of the g terms, G_FRAC fraction bits
  localparam int unsigned MUL_W = 37;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned DIV_W = 33;
  localparam int unsigned ROOT_W = 28;  // sqrt(det G0) with 24 fraction bits
  localparam int unsigned ROOT_SCALE = 48 - 2 * G_FRAC;  // det G0 carries 2 G_FRAC fraction bits
  localparam int unsigned C_W = 44;  // coefficients with 35 fraction bits
  localparam int unsigned WORD_W = 27;
  localparam int unsigned WORD_TOP = WORD_W - 1;
  localparam int unsigned BACK_W = 29;  // r, b, a with 24 fraction bits
  localparam int unsigned BACK_SHIFT = 24 - G_FRAC;
  localparam int unsigned COEF_DROP = 2 * G_FRAC - 34;  // products of the g sums to 34 fraction bits
  localparam int unsigned RB_DROP = G_FRAC - 11;  // r b to 35 fraction bits
  localparam int unsigned RA_DROP = G_FRAC - 12;  // r a to 36 fraction bits, 2 r a to 35
  localparam int unsigned FLOOR_SHIFT = 62 - G_FRAC - SPREAD_FLOOR_SHIFT;  // before recip_shift

  // STEPS
  // Clocks after the start clock at which each operand pair enters the shared multiplier or a
  // sequential unit starts. A product leaves the multiplier MUL_LATENCY clocks later.
  localparam int unsigned STEP_AD = 1;
  localparam int unsigned STEP_BB = 2;
  localparam int unsigned STEP_AA = 3;
  localparam int unsigned STEP_AB = 4;
  localparam int unsigned STEP_KAD = 5;
  localparam int unsigned STEP_RECIP_A = 2;
  localparam int unsigned STEP_DELTA = STEP_BB + MUL_LATENCY + 1;
  localparam int unsigned STEP_ROOT = STEP_DELTA + 1;
  localparam int unsigned STEP_FLOOR_MUL = STEP_KAD + MUL_LATENCY + 1;
  localparam int unsigned STEP_FLOOR = STEP_FLOOR_MUL + MUL_LATENCY + 1;
  localparam int unsigned STEP_SCALE_MUL = STEP_RECIP_A + DIV_W + 1;
  localparam int unsigned STEP_SCALE_NORM = STEP_SCALE_MUL + MUL_LATENCY + 1;
  localparam int unsigned STEP_RB_MUL = STEP_ROOT + ROOT_W + 1;
  localparam int unsigned STEP_RA_MUL = STEP_RB_MUL + 1;
  localparam int unsigned STEP_COEF = STEP_RA_MUL + MUL_LATENCY + 1;
  localparam int unsigned STEP_WIDTH = STEP_COEF + 1;
  localparam int unsigned STEP_WORDS = STEP_WIDTH + 1;
  localparam int unsigned STEP_W = $clog2(STEP_WORDS + 1);

  if (STEP_SCALE_NORM >= STEP_WORDS || STEP_FLOOR >= STEP_WORDS) begin : g_order
    $error("fg_polar_setup: the scale or floor finishes after the coefficients");
  end

  logic [STEP_W-1:0] step_q;
  logic signed [SUM_W-1:0] a_q;
  logic signed [SUM_W-1:0] b_q;
  logic signed [SUM_W-1:0] d_q;
  logic signed [SUM_W:0] trace_q;
  logic [RECIP_W-1:0] recip_q;
  logic [RECIP_SHIFT_W-1:0] recip_shift_q;
  logic [6:0] a_length_q;
  logic [DIV_W-1:0] a_norm_q;
  logic signed [MUL_W-1:0] mul_a;
  logic signed [MUL_W-1:0] mul_b;
  logic signed [PROD_W-1:0] product;
  logic signed [PROD_W-1:0] ad_q;
  logic signed [PROD_W-1:0] bb_q;
  logic signed [PROD_W-1:0] aa_q;
  logic signed [PROD_W-1:0] ab_q;
  logic signed [PROD_W-1:0] kad_q;
  logic signed [PROD_W-1:0] floor_product_q;
  logic signed [PROD_W-1:0] scale_product_q;
  logic signed [PROD_W-1:0] rb_q;
  logic signed [PROD_W-1:0] ra_q;
  logic signed [PROD_W-1:0] delta_q;
  logic [ROOT_W-1:0] root;
  logic [DIV_W-1:0] a_inverse;
  logic unused_root_busy;
  logic unused_recip_busy;
  logic signed [C_W-1:0] c_q[9];
  logic signed [BACK_W-1:0] back_q[3];
  logic [4:0] coef_shift_q;
  logic [4:0] back_shift_q;

  // STEP COUNTER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q  <= '0;
      ready_o <= 1'b0;
    end else if (start_i) begin
      step_q  <= STEP_W'(1);
      ready_o <= 1'b0;
    end else if (step_q != '0) begin
      step_q <= (step_q == STEP_W'(STEP_WORDS)) ? '0 : step_q + 1'b1;
      if (step_q == STEP_W'(STEP_WORDS)) begin
        ready_o <= 1'b1;
      end
    end
  end

  // GRAM TERMS
  always_ff @(posedge clk_i) begin
    logic signed [SUM_W-1:0] a_sum;
    logic signed [SUM_W-1:0] b_sum;
    logic signed [SUM_W-1:0] d_sum;
    if (start_i) begin
      a_sum = '0;
      b_sum = '0;
      d_sum = '0;
      for (int element = 0; element < K; element++) begin
        a_sum = a_sum + SUM_W'($signed(gcoef_i[element][0]));
        b_sum = b_sum + SUM_W'($signed(gcoef_i[element][1]));
        d_sum = d_sum + SUM_W'($signed(gcoef_i[element][2]));
      end
      a_q           <= a_sum;
      b_q           <= b_sum;
      d_q           <= d_sum;
      recip_q       <= recip_i;
      recip_shift_q <= recip_shift_i;
    end
  end

  // g00 is normalized for its reciprocal. A zero g00 only comes with det G low, where the
  // results are never used.
  always_ff @(posedge clk_i) begin
    logic [6:0] a_length;
    if (step_q == STEP_W'(1)) begin
      a_length = 7'(64 - leading_zeros(128'(a_q), 64));
      trace_q    <= (SUM_W + 1)'(a_q) + (SUM_W + 1)'(d_q);
      a_length_q <= a_length;
      a_norm_q   <= DIV_W'(64'(a_q) << (7'(DIV_W) - a_length));
    end
  end

  // SHARED MULTIPLIER
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (32'(step_q))
      STEP_AD: begin
        mul_a = MUL_W'(a_q);
        mul_b = MUL_W'(d_q);
      end
      STEP_BB: begin
        mul_a = MUL_W'(b_q);
        mul_b = MUL_W'(b_q);
      end
      STEP_AA: begin
        mul_a = MUL_W'(a_q);
        mul_b = MUL_W'(a_q);
      end
      STEP_AB: begin
        mul_a = MUL_W'(a_q);
        mul_b = MUL_W'(b_q);
      end
      STEP_KAD: begin
        mul_a = MUL_W'(trace_q);
        mul_b = MUL_W'(K);
      end
      STEP_FLOOR_MUL: begin
        mul_a = MUL_W'(kad_q);
        mul_b = MUL_W'({1'b0, recip_q});
      end
      STEP_SCALE_MUL: begin
        mul_a = MUL_W'({1'b0, recip_q});
        mul_b = MUL_W'({1'b0, a_inverse});
      end
      STEP_RB_MUL: begin
        mul_a = MUL_W'({1'b0, root});
        mul_b = MUL_W'(b_q);
      end
      STEP_RA_MUL: begin
        mul_a = MUL_W'({1'b0, root});
        mul_b = MUL_W'(a_q);
      end
      default: begin
      end
    endcase
  end

  fg_spec_mul_wide #(
      .A_W   (MUL_W),
      .B_W   (MUL_W),
      .DROP  (0),
      .SQUARE(1'b0)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (product)
  );

  always_ff @(posedge clk_i) begin
    case (32'(step_q))
      STEP_AD + MUL_LATENCY: ad_q <= product;
      STEP_BB + MUL_LATENCY: bb_q <= product;
      STEP_AA + MUL_LATENCY: aa_q <= product;
      STEP_AB + MUL_LATENCY: ab_q <= product;
      STEP_KAD + MUL_LATENCY: kad_q <= product;
      STEP_FLOOR_MUL + MUL_LATENCY: floor_product_q <= product;
      STEP_SCALE_MUL + MUL_LATENCY: scale_product_q <= product;
      STEP_RB_MUL + MUL_LATENCY: rb_q <= product;
      STEP_RA_MUL + MUL_LATENCY: ra_q <= product;
      default: begin
      end
    endcase
  end

  // DETERMINANT AND ITS ROOT
  always_ff @(posedge clk_i) begin
    if (step_q == STEP_W'(STEP_DELTA)) begin
      delta_q <= ad_q - bb_q;
    end
  end

  fg_polar_sqrt #(
      .ROOT_W(ROOT_W)
  ) u_sqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(step_q == STEP_W'(STEP_ROOT)),
      .value_i((2 * ROOT_W)'(delta_q) << ROOT_SCALE),
      .root_o (root),
      .busy_o (unused_root_busy)
  );

  // RECIPROCAL OF g00
  fg_recip #(
      .DIV_W(DIV_W)
  ) u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (step_q == STEP_W'(STEP_RECIP_A)),
      .divisor_i (a_norm_q),
      .quotient_o(a_inverse),
      .busy_o    (unused_recip_busy)
  );

  // PENCIL SCALE
  // recip * a_inverse lies in [2^63, 2^65), and its top 33 bits are the scale.
  always_ff @(posedge clk_i) begin
    if (step_q == STEP_W'(STEP_SCALE_NORM)) begin
      if (scale_product_q[64]) begin
        scale_o       <= scale_product_q[64:32];
        scale_shift_o <= 8'(recip_shift_q) + 8'(a_length_q) - 8'(G_FRAC);
      end else begin
        scale_o       <= scale_product_q[63:31];
        scale_shift_o <= 8'(recip_shift_q) + 8'(a_length_q) - 8'(G_FRAC - 1);
      end
    end
  end

  // SPREAD FLOOR
  // F = 2^-SPREAD_FLOOR_SHIFT K (g00 + g11) / det G0, from the reciprocal of the ranking unit.
  always_ff @(posedge clk_i) begin
    logic [127:0] wide;
    if (step_q == STEP_W'(STEP_FLOOR)) begin
      wide = (128'(floor_product_q) << FLOOR_SHIFT) >> recip_shift_q;
      floor_o <= (wide[127:64] != '0) ? '1 : wide[63:0];
    end
  end

  // COEFFICIENTS
  // With 35 fraction bits, the trace row is a (g00 + g11, g11 - g00, -4 g01) / 2, the difference
  // row (ad - 2b^2 -+ a^2) / 2 and 2ab, and the cross row r (-b, -b, 2a).
  always_ff @(posedge clk_i) begin
    if (step_q == STEP_W'(STEP_COEF)) begin
      c_q[0] <= C_W'((aa_q + ad_q) >>> COEF_DROP);
      c_q[1] <= C_W'((ad_q - aa_q) >>> COEF_DROP);
      c_q[2] <= -(C_W'(ab_q >>> COEF_DROP) <<< 2);
      c_q[3] <= C_W'((ad_q - (bb_q <<< 1) - aa_q) >>> COEF_DROP);
      c_q[4] <= C_W'((ad_q - (bb_q <<< 1) + aa_q) >>> COEF_DROP);
      c_q[5] <= C_W'(ab_q >>> COEF_DROP) <<< 2;
      c_q[6] <= -C_W'(rb_q >>> RB_DROP);
      c_q[7] <= -C_W'(rb_q >>> RB_DROP);
      c_q[8] <= C_W'(ra_q >>> RA_DROP);
      back_q[0] <= BACK_W'({1'b0, root});
      back_q[1] <= BACK_W'(b_q) <<< BACK_SHIFT;
      back_q[2] <= BACK_W'(a_q) <<< BACK_SHIFT;
    end
  end

  // WORD SHIFTS
  always_ff @(posedge clk_i) begin
    logic [C_W-1:0] coef_mask;
    logic [BACK_W-1:0] back_mask;
    logic [6:0] coef_length;
    logic [6:0] back_length;
    if (step_q == STEP_W'(STEP_WIDTH)) begin
      coef_mask = '0;
      back_mask = '0;
      for (int index = 0; index < 9; index++) begin
        coef_mask = coef_mask | (c_q[index] ^ {C_W{c_q[index][C_W-1]}});
      end
      for (int index = 0; index < 3; index++) begin
        back_mask = back_mask | (back_q[index] ^ {BACK_W{back_q[index][BACK_W-1]}});
      end
      coef_length = 7'(C_W - leading_zeros(128'(coef_mask), C_W));
      back_length = 7'(BACK_W - leading_zeros(128'(back_mask), BACK_W));
      coef_shift_q <= (coef_length > 7'(WORD_TOP)) ? 5'(coef_length - 7'(WORD_TOP)) : '0;
      back_shift_q <= (back_length > 7'(WORD_TOP)) ? 5'(back_length - 7'(WORD_TOP)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == STEP_W'(STEP_WORDS)) begin
      for (int index = 0; index < 9; index++) begin
        coef_o[index] <= WORD_W'(c_q[index] >>> coef_shift_q);
      end
      for (int index = 0; index < 3; index++) begin
        back_o[index] <= WORD_W'(back_q[index] >>> back_shift_q);
      end
      coef_shift_o <= coef_shift_q;
    end
  end

  logic unused_products;
  assign unused_products = ^{delta_q[PROD_W-1:2*ROOT_W], scale_product_q[PROD_W-1:65],
                             scale_product_q[30:0], ab_q[PROD_W-1:C_W], kad_q[PROD_W-1:MUL_W]};

endmodule
