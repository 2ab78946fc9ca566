// Pointing-angle Gram terms, det G0 and its reciprocal by long division.
module fg_rank_recip
  import fg_pkg::*;
#(
  parameter int unsigned K = 8,
  localparam int unsigned CLOCKS = K + 76  // start to the reciprocal
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         start_i,
  input  logic [            K-1:0][VEC_W-1:0]          cos_i,         // held while running
  input  logic [            K-1:0][VEC_W-1:0]          sin_i,
  output logic [            K-1:0][      2:0][G_W-1:0] gcoef_o,
  output logic                                         det_low_o,     // det G0 < 1/16
  output logic [      RECIP_W-1:0]                     recip_o,
  output logic [RECIP_SHIFT_W-1:0]                     recip_shift_o
);

  localparam int unsigned STEP_W = $clog2(CLOCKS + 1);
  localparam int unsigned ELEMENT_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned SPLIT = VEC_W / 2;
  localparam int unsigned PRODUCT_W = 2 * VEC_W;
  localparam int unsigned G_DROP = 2 * VEC_FRAC - G_FRAC;
  localparam int unsigned SUM_W = G_W + $clog2(K) + 1;
  localparam int unsigned DET_SPLIT = SUM_W / 2;
  localparam int unsigned DET_W = 2 * SUM_W + 1;  // det G0 with 2 * G_FRAC fraction bits
  localparam int unsigned DET_LO_W = DET_W / 2;
  localparam int unsigned DET_HI_W = DET_W - DET_LO_W;
  localparam int unsigned LENGTH_W = $clog2(DET_W + 1);
  localparam int unsigned LOW_BIT = 2 * G_FRAC - 4;  // det below 2^-4
  localparam int unsigned SMALL_LIMIT = 1 << (2 * G_FRAC - RECIP_W);  // quotients of 2^32 and up
  localparam int unsigned SMALL_W = 2 * G_FRAC - RECIP_W + 1;
  localparam int unsigned SHIFT_OFFSET = 2 * G_FRAC - RECIP_W + 1;  // recip_shift = length - offset

  // Schedule, in clocks after start
  localparam int unsigned SUMS_AT = K + 4;
  localparam int unsigned DET_AT = SUMS_AT + 4;
  localparam int unsigned LENGTH_AT = DET_AT + 1;
  localparam int unsigned NORM_AT = LENGTH_AT + 1;
  localparam int unsigned DIVIDE_AT = NORM_AT + 1;

  // SEQUENCE
  logic              run_q;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      run_q  <= 1'b1;
      step_q <= '0;
    end else if (run_q) begin
      run_q  <= step_q != STEP_W'(CLOCKS - 1);
      step_q <= step_q + 1'b1;
    end
  end

  // GRAM TERMS, ONE ELEMENT PER CLOCK
  logic                                       issue;
  logic        [ELEMENT_W-1:0]                issue_element;
  logic signed [    VEC_W-1:0]                c;
  logic signed [    VEC_W-1:0]                s;
  logic signed [    VEC_W-1:0]                c_q;
  logic signed [    VEC_W-1:0]                s_q;
  logic                                       operand_valid_q;
  logic        [ELEMENT_W-1:0]                operand_element_q;
  logic signed [PRODUCT_W-1:0]                part_lo_q         [3];
  logic signed [PRODUCT_W-1:0]                part_hi_q         [3];
  logic signed [PRODUCT_W-1:0]                product_q         [3];
  logic        [          2:0]                stage_valid_q;
  logic        [          1:0][ELEMENT_W-1:0] stage_element_q;

  assign issue         = run_q && step_q < STEP_W'(K);
  assign issue_element = ELEMENT_W'(step_q);

  always_comb begin
    c = '0;
    s = '0;
    for (int unsigned n = 0; n < K; n++) begin
      if (issue_element == ELEMENT_W'(n)) begin
        c = cos_i[n];
        s = sin_i[n];
      end
    end
  end

  // operands are registered to keep the element select off the multipliers
  always_ff @(posedge clk_i) begin
    c_q               <= c;
    s_q               <= s;
    operand_element_q <= issue_element;
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else begin
      operand_valid_q <= issue;
    end
  end

  // cos^2, cos sin and sin^2, each multiply over two stages
  always_ff @(posedge clk_i) begin
    part_lo_q[0] <= c_q * $signed({1'b0, c_q[SPLIT-1:0]});
    part_hi_q[0] <= c_q * $signed(c_q[VEC_W-1:SPLIT]);
    part_lo_q[1] <= c_q * $signed({1'b0, s_q[SPLIT-1:0]});
    part_hi_q[1] <= c_q * $signed(s_q[VEC_W-1:SPLIT]);
    part_lo_q[2] <= s_q * $signed({1'b0, s_q[SPLIT-1:0]});
    part_hi_q[2] <= s_q * $signed(s_q[VEC_W-1:SPLIT]);
    for (int unsigned t = 0; t < 3; t++) begin
      product_q[t] <= (part_hi_q[t] <<< SPLIT) + part_lo_q[t];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], operand_valid_q};
    end
    stage_element_q <= {stage_element_q[0], operand_element_q};
  end

  // Round half up to G_FRAC fraction bits. With both factors within +-(2^17 - 1) the
  // result stays inside +-(2^G_FRAC - 1), so no saturation is needed.
  logic signed [G_W+1:0] rounded[3];
  logic signed [G_W-1:0] coef   [3];
  logic signed [G_W-1:0] coef_q [3];

  always_comb begin
    for (int unsigned t = 0; t < 3; t++) begin
      rounded[t] = ((G_W + 2)'(product_q[t] >>> (G_DROP - 1)) + (G_W + 2)'(1)) >>> 1;
      coef[t] = G_W'(rounded[t]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      for (int unsigned t = 0; t < 3; t++) begin
        gcoef_o[stage_element_q[1]][t] <= coef[t];
      end
      coef_q <= coef;
    end
  end

  // sums of G0
  logic signed [SUM_W-1:0] g00_q;
  logic signed [SUM_W-1:0] g01_q;
  logic signed [SUM_W-1:0] g11_q;

  always_ff @(posedge clk_i) begin
    if (run_q && step_q == STEP_W'(0)) begin
      g00_q <= '0;
      g01_q <= '0;
      g11_q <= '0;
    end else if (stage_valid_q[2]) begin
      g00_q <= g00_q + SUM_W'(coef_q[0]);
      g01_q <= g01_q + SUM_W'(coef_q[1]);
      g11_q <= g11_q + SUM_W'(coef_q[2]);
    end
  end

  // DETERMINANT
  logic signed [   DET_W-1:0] diag_lo_q;
  logic signed [   DET_W-1:0] diag_hi_q;
  logic signed [   DET_W-1:0] cross_lo_q;
  logic signed [   DET_W-1:0] cross_hi_q;
  logic signed [   DET_W-1:0] diag_q;
  logic signed [   DET_W-1:0] cross_q;
  logic        [DET_LO_W-1:0] det_lo_q;
  logic                       borrow_q;
  logic        [DET_HI_W-1:0] diag_top_q;
  logic        [DET_HI_W-1:0] cross_top_q;
  logic signed [   DET_W-1:0] det;
  logic        [DET_HI_W-1:0] det_hi_q;

  always_ff @(posedge clk_i) begin
    diag_lo_q            <= g00_q * $signed({1'b0, g11_q[DET_SPLIT-1:0]});
    diag_hi_q            <= g00_q * $signed(g11_q[SUM_W-1:DET_SPLIT]);
    cross_lo_q           <= g01_q * $signed({1'b0, g01_q[DET_SPLIT-1:0]});
    cross_hi_q           <= g01_q * $signed(g01_q[SUM_W-1:DET_SPLIT]);
    diag_q               <= (diag_hi_q <<< DET_SPLIT) + diag_lo_q;
    cross_q              <= (cross_hi_q <<< DET_SPLIT) + cross_lo_q;
    {borrow_q, det_lo_q} <= {1'b0, diag_q[DET_LO_W-1:0]} - {1'b0, cross_q[DET_LO_W-1:0]};
    diag_top_q           <= diag_q[DET_W-1:DET_LO_W];
    cross_top_q          <= cross_q[DET_W-1:DET_LO_W];
    det_hi_q             <= diag_top_q - cross_top_q - DET_HI_W'(borrow_q);
  end

  assign det = {det_hi_q, det_lo_q};

  // NORMALIZE
  logic                small_q;  // det G0 of SMALL_LIMIT units or less, negative included
  logic [   DET_W-2:0] det_clamped_q;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] length_q;
  logic [   DET_W-2:0] det_normal;
  logic                power_q;  // det G0 is a power of two

  always_comb begin
    length = '0;
    for (int unsigned bit_index = 0; bit_index < DET_W - 1; bit_index++) begin
      if (det_clamped_q[bit_index]) begin
        length = LENGTH_W'(bit_index + 1);
      end
    end
  end

  assign det_normal = det_clamped_q << (LENGTH_W'(DET_W - 1) - length_q);

  always_ff @(posedge clk_i) begin
    if (run_q && step_q == STEP_W'(DET_AT)) begin
      det_low_o <= det[DET_W-1] || det[DET_W-2:LOW_BIT] == '0;
      small_q       <= det[DET_W-1] ||
          (det[DET_W-2:SMALL_W] == '0 && det[SMALL_W-1:0] <= SMALL_W'(SMALL_LIMIT));
      det_clamped_q <= det[DET_W-2:0];
    end
    if (run_q && step_q == STEP_W'(LENGTH_AT)) begin
      length_q <= length;
    end
    if (run_q && step_q == STEP_W'(NORM_AT)) begin
      power_q <= det_normal[DET_W-3:0] == '0;
    end
    if (run_q && step_q == STEP_W'(DIVIDE_AT)) begin
      if (small_q) begin
        recip_shift_o <= '0;
      end else if (power_q) begin
        recip_shift_o <= RECIP_SHIFT_W'(length_q - LENGTH_W'(SHIFT_OFFSET + 1));
      end else begin
        recip_shift_o <= RECIP_SHIFT_W'(length_q - LENGTH_W'(SHIFT_OFFSET));
      end
    end
  end

  // LONG DIVISION
  // The quotient floor(2^(DET_W + 30) / divisor) takes one bit per two clocks,
  // because the wide subtraction is split into halves.
  logic [RECIP_W-1:0] quotient;
  logic               unused_divide_busy;

  fg_recip #(
      .DIV_W     (DET_W - 1),
      .QUOTIENT_W(RECIP_W),
      .ONES      (1'b0),
      .HALVES    (1'b1)
  ) u_divide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (run_q && step_q == STEP_W'(NORM_AT)),
      .divisor_i (det_normal),
      .quotient_o(quotient),
      .busy_o    (unused_divide_busy)
  );

  // A power of two divides exactly to 2^32, so it takes 2^31 with one shift less.
  always_comb begin
    if (small_q) begin
      recip_o = '1;
    end else if (power_q) begin
      recip_o = RECIP_W'(1) << (RECIP_W - 1);
    end else begin
      recip_o = quotient;
    end
  end

endmodule
