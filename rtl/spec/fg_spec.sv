// Reduced-dimension polarization spectrum per grid point.
module fg_spec
  import fg_pkg::*;
#(
    parameter int unsigned N       = 16,
    parameter int unsigned SPEC_II = 1
) (
    input logic            clk_i,
    input logic            rst_ni,
          fg_sub_if.dst    sub,
          fg_steer_if.dst  steer,
          fg_pval_if.src   pval,
          fg_pencil_if.src pencil
);

  localparam int unsigned K = N / 2;
  localparam int unsigned K_LEVELS = $clog2(K);
  localparam bit SHARE = SPEC_II > 1;  // each multiplier serves two products

  // FORMATS
  // Fraction bits before the block shifts: W VEC_FRAC + COL_FRAC, the H, G and A terms 40, the
  // numerator 24.
  localparam int unsigned PROD_W = VEC_W + COL_W;
  localparam int unsigned W_FRAC = VEC_FRAC + COL_FRAC;
  localparam int unsigned W_SUM_W = PROD_W + $clog2(2 * K);
  localparam int unsigned W_W = W_FRAC + 3;  // |W| < 4 for columns of norm at most one
  localparam int unsigned W_MASK_W = W_W - 1;
  localparam int unsigned TERM_W = 51;
  localparam int unsigned TERM_FRAC = 40;
  localparam int unsigned H_DROP = 2 * W_FRAC - TERM_FRAC;
  localparam int unsigned H_PROD_W = 2 * W_W - H_DROP;
  localparam int unsigned H_SUM_W = H_PROD_W + K_LEVELS;
  localparam int unsigned SQ_W = 2 * VEC_W;  // c^2 and s^2
  localparam int unsigned E_W = 20;
  localparam int unsigned GCOEF_W = G_W + 1;
  localparam int unsigned EG_DROP = 2 * VEC_FRAC + G_FRAC - TERM_FRAC;
  localparam int unsigned EG_W = E_W + GCOEF_W - EG_DROP;
  localparam int unsigned EG_SUM_W = EG_W + K_LEVELS;
  localparam int unsigned G0_W = GCOEF_W + K_LEVELS;
  localparam int unsigned G0_SHIFT = TERM_FRAC - G_FRAC;
  localparam int unsigned A_MASK_W = TERM_W - 1;
  localparam int unsigned DET_W = 37;
  localparam int unsigned DET_DROP = TERM_W - DET_W;
  localparam int unsigned SQ_DROP = 28;  // squares of the determinant operands
  localparam int unsigned D_W = 2 * DET_W - SQ_DROP;
  localparam int unsigned NUM_W = 44;
  localparam int unsigned NUM_FRAC = 2 * TERM_FRAC - 2 * DET_DROP - SQ_DROP;
  localparam int unsigned NUM_MANT_W = 19;
  localparam int unsigned RECIP_TOP_W = 19;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned CODE_EXP_W = 10;  // signed exponent before it is placed in the code
  localparam int EXP_OFFSET = PCODE_BIAS + (NUM_W - NUM_MANT_W) + (RECIP_W - RECIP_TOP_W) - NUM_FRAC;
  localparam logic signed [SQ_W:0] UNIT = (SQ_W + 1)'(1) <<< (2 * VEC_FRAC);

  // PIPELINE LENGTHS
  localparam int unsigned NORM_LATENCY = 3;  // operands and mask, shift count, shift
  localparam int unsigned W_LATENCY = spec_wcol_latency(K, SHARE);
  localparam int unsigned H_BANK_LATENCY = spec_mul_latency(W_W, W_W, SHARE);
  localparam int unsigned SQ_BANK_LATENCY = spec_mul_latency(VEC_W, VEC_W, SHARE);
  localparam int unsigned EG_BANK_LATENCY = spec_mul_latency(GCOEF_W, E_W, SHARE);
  localparam int unsigned DET_BANK_LATENCY = spec_mul_latency(DET_W, DET_W, SHARE);
  localparam int unsigned CODE_LATENCY = spec_code_latency(NUM_MANT_W, RECIP_TOP_W, SHARE);
  localparam int unsigned H_LATENCY = W_LATENCY + NORM_LATENCY + H_BANK_LATENCY + K_LEVELS + 1;
  localparam int unsigned G_LATENCY = 1 + SQ_BANK_LATENCY + 1 + EG_BANK_LATENCY + K_LEVELS + 1;
  localparam int unsigned G_DELAY = H_LATENCY - G_LATENCY;
  localparam int unsigned DET_LATENCY = H_LATENCY + NORM_LATENCY;
  localparam int unsigned LATENCY = DET_LATENCY + DET_BANK_LATENCY + CODE_LATENCY;
  localparam int unsigned SIGMA_DELAY = H_BANK_LATENCY + K_LEVELS + 4;

  if (LATENCY != spec_latency(N, SPEC_II)) begin : g_latency_match
    $error("fg_spec: spec_latency() does not match the pipeline");
  end

  // COUNTS
  localparam int unsigned TAG_W = 2 * ANGLE_W + META_W;
  localparam int unsigned TAG_DEPTH = 1 << $clog2(LATENCY / SPEC_II + 1);
  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);

  logic in_valid_q;
  logic signed [VEC_W-1:0] c_q[K];  // the squares' copy
  logic signed [VEC_W-1:0] s_q[K];
  logic signed [W_SUM_W-1:0] w_sum[K][2];
  logic [K-1:0] w_column_valid;
  logic w_valid;
  logic w_raw_valid_q;
  logic signed [W_W-1:0] w_raw_q[3*K];
  logic [W_MASK_W-1:0] w_mask_q;
  logic w_count_valid_q;
  logic signed [W_W-1:0] w_hold_q[3*K];
  logic [SHIFT_W-1:0] sigma_q;
  logic [SHIFT_W-1:0] sigma_late;
  logic h_in_valid_q;
  logic signed [W_W-1:0] h_in_q[3*K];
  logic signed [H_PROD_W-1:0] h_prod[3*K];
  logic h_prod_valid;
  logic signed [H_SUM_W-1:0] h_sum[3];
  logic h_sum_valid;
  logic h_valid_q;
  logic signed [TERM_W-1:0] h_plus_q;
  logic signed [TERM_W-1:0] h_minus_q;
  logic signed [TERM_W-1:0] h_cross_q;
  logic signed [GCOEF_W-1:0] coef_q[3*K];
  logic signed [G0_W-1:0] g0_plus_q;
  logic signed [G0_W-1:0] g0_minus_q;
  logic signed [G0_W-1:0] g0_cross_q;
  logic signed [VEC_W-1:0] sq_in[2*K];
  logic signed [SQ_W-1:0] sq_prod[2*K];
  logic sq_valid;
  logic e_valid_q;
  logic signed [E_W-1:0] e_q[K];
  logic signed [E_W-1:0] eg_a[3*K];
  logic signed [EG_W-1:0] eg_prod[3*K];
  logic unused_eg_valid;  // the G terms are timed by their alignment delay
  logic signed [EG_SUM_W-1:0] eg_sum[3];
  logic signed [TERM_W-1:0] g_plus_q;
  logic signed [TERM_W-1:0] g_minus_q;
  logic signed [TERM_W-1:0] g_cross_q;
  logic signed [TERM_W-1:0] g_plus;
  logic signed [TERM_W-1:0] g_minus;
  logic signed [TERM_W-1:0] g_cross;
  logic a_valid_q;
  logic signed [TERM_W-1:0] a_q[3];
  logic a_count_valid_q;
  logic signed [TERM_W-1:0] a_hold_q[3];
  logic [SHIFT_W-1:0] tau_q;
  logic pencil_valid_q;
  logic signed [DET_W-1:0] pencil_q[3];  // A terms after the block shift
  logic signed [CODE_EXP_W-1:0] pencil_exp_q;  // code exponent of the shifted terms
  logic signed [CODE_EXP_W-1:0] pencil_exp_late;
  logic signed [D_W-1:0] det_prod[3];
  logic det_prod_valid;
  logic code_valid;
  logic [PCODE_W-1:0] code;
  logic [TAG_W-1:0] tag_mem_q[TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_write_q;
  logic [TAG_PTR_W-1:0] tag_read_q;
  logic [TAG_PTR_W-1:0] tag_read_next;
  logic [TAG_W-1:0] tag_q;
  logic [TAG_PTR_W-1:0] pencil_read_q;
  logic [TAG_W-1:0] pencil_tag_q;
  logic [pencil.SHIFT_W-1:0] pencil_shift_q;

  // INPUT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= steer.valid;
    end
  end

  // The operands of the squares load on valid only, so they hold while a shared multiplier takes
  // its second product.
  always_ff @(posedge clk_i) begin
    if (steer.valid) begin
      for (int element = 0; element < K; element++) begin
        c_q[element] <= steer.c[element];
        s_q[element] <= steer.s[element];
      end
    end
  end

  // W COLUMNS
  for (genvar column = 0; column < K; column++) begin : g_w_column
    fg_spec_wcol #(
        .K    (K),
        .SHARE(SHARE)
    ) u_wcol (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(steer.valid),
        .c_i    (steer.c),
        .s_i    (steer.s),
        .col_i  (sub.col[column]),
        .valid_o(w_column_valid[column]),
        .w_o    (w_sum[column])
    );
  end

  // The columns run in step, so the first column's strobe times them all.
  assign w_valid = w_column_valid[0];

  logic unused_w_column_valid;
  assign unused_w_column_valid = ^w_column_valid[K-1:1];

  // W BLOCK SHIFT
  // In the noise form det H is homogeneous of degree 4 in W, so every W of a point is shifted left
  // by a common sigma that brings the largest W0 or W1 to bit W_FRAC. The code exponent takes
  // 4 sigma back. The sums W0 + W1 keep one bit of headroom. The signal form needs G - H, so sigma is 0.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_raw_valid_q   <= 1'b0;
      w_count_valid_q <= 1'b0;
      h_in_valid_q    <= 1'b0;
    end else begin
      w_raw_valid_q   <= w_valid;
      w_count_valid_q <= w_raw_valid_q;
      h_in_valid_q    <= w_count_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [W_MASK_W-1:0] mask;
    mask = '0;
    for (int column = 0; column < K; column++) begin
      w_raw_q[column] <= W_W'(w_sum[column][0]);
      w_raw_q[K+column] <= W_W'(w_sum[column][1]);
      w_raw_q[2*K+column] <= W_W'(w_sum[column][0]) + W_W'(w_sum[column][1]);
      for (int half = 0; half < 2; half++) begin
        mask = mask | (W_MASK_W'(w_sum[column][half]) ^ {W_MASK_W{w_sum[column][half][W_W-1]}});
      end
    end
    w_mask_q <= mask;
  end

  // The shift count has a reset so that synthesis may copy it for its 3K shifters.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sigma_q <= '0;
    end else if (sub.noise_form) begin
      sigma_q <= SHIFT_W'(leading_zeros(64'({w_mask_q[W_MASK_W-1] | w_mask_q[W_MASK_W-2],
                                             w_mask_q[W_MASK_W-3:0]}), W_MASK_W - 1));
    end else begin
      sigma_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    w_hold_q <= w_raw_q;
  end

  always_ff @(posedge clk_i) begin
    if (w_count_valid_q) begin
      for (int index = 0; index < 3 * K; index++) begin
        h_in_q[index] <= w_hold_q[index] <<< sigma_q;
      end
    end
  end

  // H SQUARES
  // W0^2, W1^2 and (W0 + W1)^2 give H00, H11 and, by difference, twice H01.
  fg_spec_mul_bank #(
      .COUNT (3 * K),
      .A_W   (W_W),
      .B_W   (W_W),
      .DROP  (H_DROP),
      .SQUARE(1'b1),
      .SHARE (SHARE)
  ) u_h_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(h_in_valid_q),
      .a_i    (h_in_q),
      .b_i    (h_in_q),
      .valid_o(h_prod_valid),
      .p_o    (h_prod)
  );

  // H SUMS
  for (genvar group = 0; group < 3; group++) begin : g_h_group
    logic signed [H_PROD_W-1:0] terms[K];

    for (genvar column = 0; column < K; column++) begin : g_column
      assign terms[column] = h_prod[group*K+column];
    end

    fg_spec_sum #(
        .COUNT(K),
        .IN_W (H_PROD_W)
    ) u_sum (
        .clk_i(clk_i),
        .x_i  (terms),
        .sum_o(h_sum[group])
    );
  end

  fg_spec_strobe #(
      .DEPTH(K_LEVELS)
  ) u_h_strobe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (h_prod_valid),
      .q_o   (h_sum_valid)
  );

  // H TERMS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= h_sum_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    h_plus_q  <= TERM_W'(h_sum[0]) + TERM_W'(h_sum[1]);
    h_minus_q <= TERM_W'(h_sum[0]) - TERM_W'(h_sum[1]);
    h_cross_q <= (TERM_W'(h_sum[2]) - TERM_W'(h_sum[0]) - TERM_W'(h_sum[1])) >>> 1;
  end

  // POINTING COEFFICIENTS
  // G0 and the coefficients of the unit-circle correction are constant over a dwell.
  always_ff @(posedge clk_i) begin
    for (int element = 0; element < K; element++) begin
      coef_q[element] <= GCOEF_W'($signed(
          sub.gcoef[element][0]
      )) + GCOEF_W'($signed(
          sub.gcoef[element][2]
      ));
      coef_q[K+element] <= GCOEF_W'($signed(
          sub.gcoef[element][0]
      )) - GCOEF_W'($signed(
          sub.gcoef[element][2]
      ));
      coef_q[2*K+element] <= GCOEF_W'($signed(sub.gcoef[element][1]));
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [G0_W-1:0] plus_sum;
    logic signed [G0_W-1:0] minus_sum;
    logic signed [G0_W-1:0] cross_sum;
    plus_sum  = '0;
    minus_sum = '0;
    cross_sum = '0;
    for (int element = 0; element < K; element++) begin
      plus_sum  = plus_sum + G0_W'(coef_q[element]);
      minus_sum = minus_sum + G0_W'(coef_q[K+element]);
      cross_sum = cross_sum + G0_W'(coef_q[2*K+element]);
    end
    g0_plus_q  <= plus_sum;
    g0_minus_q <= minus_sum;
    g0_cross_q <= cross_sum;
  end

  // SQUARES OF c AND s
  always_comb begin
    for (int element = 0; element < K; element++) begin
      sq_in[element]   = c_q[element];
      sq_in[K+element] = s_q[element];
    end
  end

  fg_spec_mul_bank #(
      .COUNT (2 * K),
      .A_W   (VEC_W),
      .B_W   (VEC_W),
      .DROP  (0),
      .SQUARE(1'b1),
      .SHARE (SHARE)
  ) u_sq_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .a_i    (sq_in),
      .b_i    (sq_in),
      .valid_o(sq_valid),
      .p_o    (sq_prod)
  );

  // UNIT CIRCLE ERROR
  // The steering unit keeps c and s within 0.75 LSB of the cosine and sine, so |c^2 + s^2 - 1| is
  // below 2^-15 and fits 20 bits without saturation. The checker asserts the bound.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= sq_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_valid) begin
      for (int element = 0; element < K; element++) begin
        e_q[element] <= E_W'((SQ_W + 1)'(sq_prod[element]) + (SQ_W + 1)'(sq_prod[K+element]) - UNIT);
      end
    end
  end

  // CORRECTION PRODUCTS
  always_comb begin
    for (int group = 0; group < 3; group++) begin
      for (int element = 0; element < K; element++) begin
        eg_a[group*K+element] = e_q[element];
      end
    end
  end

  // The coefficient is the first operand, so that the narrower e_n is cut into chunks.
  fg_spec_mul_bank #(
      .COUNT (3 * K),
      .A_W   (GCOEF_W),
      .B_W   (E_W),
      .DROP  (EG_DROP),
      .SQUARE(1'b0),
      .SHARE (SHARE)
  ) u_eg_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(e_valid_q),
      .a_i    (coef_q),
      .b_i    (eg_a),
      .valid_o(unused_eg_valid),
      .p_o    (eg_prod)
  );

  // CORRECTION SUMS
  for (genvar group = 0; group < 3; group++) begin : g_g_group
    logic signed [EG_W-1:0] terms[K];

    for (genvar element = 0; element < K; element++) begin : g_element
      assign terms[element] = eg_prod[group*K+element];
    end

    fg_spec_sum #(
        .COUNT(K),
        .IN_W (EG_W)
    ) u_sum (
        .clk_i(clk_i),
        .x_i  (terms),
        .sum_o(eg_sum[group])
    );
  end

  // G TERMS
  always_ff @(posedge clk_i) begin
    g_plus_q  <= (TERM_W'(g0_plus_q) <<< G0_SHIFT) + TERM_W'(eg_sum[0]);
    g_minus_q <= (TERM_W'(g0_minus_q) <<< G0_SHIFT) + TERM_W'(eg_sum[1]);
    g_cross_q <= (TERM_W'(g0_cross_q) <<< G0_SHIFT) + TERM_W'(eg_sum[2]);
  end

  fg_spec_delay #(
      .W    (3 * TERM_W),
      .DEPTH(G_DELAY)
  ) u_g_delay (
      .clk_i(clk_i),
      .d_i  ({g_plus_q, g_minus_q, g_cross_q}),
      .q_o  ({g_plus, g_minus, g_cross})
  );

  // A TERMS
  // The subtraction G - H is exact, so the block shift below keeps deep valleys of the signal form.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q       <= 1'b0;
      a_count_valid_q <= 1'b0;
      pencil_valid_q  <= 1'b0;
    end else begin
      a_valid_q       <= h_valid_q;
      a_count_valid_q <= a_valid_q;
      pencil_valid_q  <= a_count_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub.noise_form) begin
      a_q[0] <= h_plus_q;
      a_q[1] <= h_minus_q;
      a_q[2] <= h_cross_q;
    end else begin
      a_q[0] <= g_plus - h_plus_q;
      a_q[1] <= g_minus - h_minus_q;
      a_q[2] <= g_cross - h_cross_q;
    end
  end

  // A BLOCK SHIFT
  // tau brings the largest A term to bit 35 of the determinant operands.
  always_ff @(posedge clk_i) begin
    logic [A_MASK_W-1:0] mask;
    mask = '0;
    for (int term = 0; term < 3; term++) begin
      mask = mask | (A_MASK_W'(a_q[term]) ^ {A_MASK_W{a_q[term][TERM_W-1]}});
    end
    if (!rst_ni) begin
      tau_q <= '0;
    end else begin
      tau_q <= SHIFT_W'(leading_zeros(64'(mask), A_MASK_W));
    end
  end

  always_ff @(posedge clk_i) begin
    a_hold_q <= a_q;
  end

  fg_spec_delay #(
      .W    (SHIFT_W),
      .DEPTH(SIGMA_DELAY)
  ) u_sigma_delay (
      .clk_i(clk_i),
      .d_i  (sigma_q),
      .q_o  (sigma_late)
  );

  always_ff @(posedge clk_i) begin
    if (a_count_valid_q) begin
      for (int term = 0; term < 3; term++) begin
        pencil_q[term] <= DET_W'((a_hold_q[term] <<< tau_q) >>> DET_DROP);
      end
      pencil_exp_q <= CODE_EXP_W'(EXP_OFFSET) - (CODE_EXP_W'(sigma_late) <<< 2) -
          (CODE_EXP_W'(tau_q) <<< 1) - CODE_EXP_W'(sub.recip_shift);
    end
  end

  // DET SQUARES
  // det A = ((A00 + A11)^2 - (A00 - A11)^2) / 4 - A01^2
  fg_spec_mul_bank #(
      .COUNT (3),
      .A_W   (DET_W),
      .B_W   (DET_W),
      .DROP  (SQ_DROP),
      .SQUARE(1'b1),
      .SHARE (SHARE)
  ) u_det_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pencil_valid_q),
      .a_i    (pencil_q),
      .b_i    (pencil_q),
      .valid_o(det_prod_valid),
      .p_o    (det_prod)
  );

  fg_spec_delay #(
      .W    (CODE_EXP_W),
      .DEPTH(DET_BANK_LATENCY)
  ) u_pencil_exp_delay (
      .clk_i(clk_i),
      .d_i  (pencil_exp_q),
      .q_o  (pencil_exp_late)
  );

  // CODE
  fg_spec_code #(
      .D_W        (D_W),
      .NUM_W      (NUM_W),
      .NUM_MANT_W (NUM_MANT_W),
      .RECIP_TOP_W(RECIP_TOP_W),
      .CODE_EXP_W (CODE_EXP_W),
      .SHARE      (SHARE)
  ) u_code (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(det_prod_valid),
      .det_i  (det_prod),
      .exp_i  (pencil_exp_late),
      .recip_i(sub.recip),
      .valid_o(code_valid),
      .code_o (code)
  );

  // POINT TAG
  assign tag_read_next = code_valid ? tag_read_q + 1'b1 : tag_read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_write_q   <= '0;
      tag_read_q    <= '0;
      pencil_read_q <= '0;
    end else begin
      if (steer.valid) begin
        tag_write_q <= tag_write_q + 1'b1;
      end
      tag_read_q <= tag_read_next;
      if (a_count_valid_q) begin
        pencil_read_q <= pencil_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (steer.valid) begin
      tag_mem_q[tag_write_q] <= {steer.az, steer.el, steer.meta};
    end
  end

  // The tag register reads the entry after the one leaving, so it holds the tag of the next code
  // when that code leaves the code register. Between points it shows the oldest waiting entry.
  always_ff @(posedge clk_i) begin
    tag_q <= tag_mem_q[tag_read_next];
  end

  // PENCIL TAP
  // The shifted A terms are the pencil terms. Their tag is read from the same FIFO by a second
  // pointer, which always trails the writer.
  always_ff @(posedge clk_i) begin
    if (a_count_valid_q) begin
      pencil_tag_q   <= tag_mem_q[pencil_read_q];
      pencil_shift_q <= (pencil.SHIFT_W'(sigma_late) <<< 1) + pencil.SHIFT_W'(tau_q);
    end
  end

  assign pencil.valid = pencil_valid_q;
  assign pencil.plus = pencil_q[0];
  assign pencil.minus = pencil_q[1];
  assign pencil.mixed = pencil_q[2];
  assign pencil.shift = pencil_shift_q;
  assign pencil.az = pencil_tag_q[TAG_W-1-:ANGLE_W];
  assign pencil.el = pencil_tag_q[META_W+:ANGLE_W];
  assign pencil.meta = pencil_tag_q[META_W-1:0];

  // OUTPUT
  assign pval.valid = code_valid;
  assign pval.pcode = code;
  assign pval.az = tag_q[TAG_W-1-:ANGLE_W];
  assign pval.el = tag_q[META_W+:ANGLE_W];
  assign pval.meta = tag_q[META_W-1:0];

endmodule
