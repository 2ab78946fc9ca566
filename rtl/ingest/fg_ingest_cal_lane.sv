// Complex gain of one channel on a single time-shared multiplier.
module fg_ingest_cal_lane
  import fg_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            load_i,
  input  logic [SAMPLE_W-1:0]             re_i,
  input  logic [SAMPLE_W-1:0]             im_i,
  input  logic [         1:0][COEF_W-1:0] coef_i,              // [0] real, [1] imaginary
  input  logic                            apply_i,
  input  logic [  COEF_W-1:0]             set_real_i,          // real part a start applies
  input  logic                            next_coef_imag_i,    // operands of the next product
  input  logic                            next_sample_imag_i,
  input  logic                            real_load_i,
  input  logic                            real_sub_i,
  input  logic                            real_round_i,
  input  logic                            imag_load_i,
  input  logic                            imag_add_i,
  output logic [SAMPLE_W-1:0]             re_o,
  output logic [SAMPLE_W-1:0]             im_o,
  output logic                            saturated_o
);

  localparam int unsigned CHUNK_W = 6;  // sample bits per partial product
  localparam int unsigned TOP_W = SAMPLE_W - 2 * CHUNK_W;
  localparam int unsigned PART_W = COEF_W + CHUNK_W + 1;
  localparam int unsigned PROD_W = COEF_W + SAMPLE_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SHIFT = COEF_FRAC;
  localparam int unsigned HEAD_W = SUM_W - SHIFT - SAMPLE_W + 1;  // bits that must agree

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);
  localparam sample_t SAMPLE_MAX = sample_t'({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam sample_t SAMPLE_MIN = sample_t'({1'b1, {(SAMPLE_W - 1) {1'b0}}});

  function automatic logic fits(input sum_t value);
    return value[SUM_W-1-:HEAD_W] == {HEAD_W{value[SUM_W-1]}};
  endfunction

  function automatic sample_t limit(input sum_t value);
    if (fits(value)) begin
      return value[SHIFT+:SAMPLE_W];
    end
    return value[SUM_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  endfunction

  // OPERANDS
  // The operands of each product are selected a clock ahead and registered,
  // so the multiplier starts from registers. The first product takes the
  // sample from the input and, on a start, the coefficient being applied,
  // because the active set shows it only from the next clock.
  sample_t re_q;
  sample_t im_q;
  coef_t   factor_q;
  sample_t sample_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      re_q <= re_i;
      im_q <= im_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_coef_imag_i) begin
      factor_q <= coef_i[1];
    end else if (apply_i) begin
      factor_q <= set_real_i;
    end else begin
      factor_q <= coef_i[0];
    end
    if (next_sample_imag_i) begin
      sample_q <= im_q;
    end else if (load_i) begin
      sample_q <= re_i;
    end else begin
      sample_q <= re_q;
    end
  end

  // MULTIPLIER, PARTIAL PRODUCTS
  // The sample is cut into two unsigned 6-bit chunks and a signed top chunk.
  part_t low_q;
  part_t middle_q;
  part_t top_q;

  always_ff @(posedge clk_i) begin
    low_q    <= part_t'(factor_q) * part_t'($signed({1'b0, sample_q[CHUNK_W-1:0]}));
    middle_q <= part_t'(factor_q) * part_t'($signed({1'b0, sample_q[2*CHUNK_W-1:CHUNK_W]}));
    top_q    <= part_t'(factor_q) * part_t'($signed(sample_q[SAMPLE_W-1-:TOP_W]));
  end

  // MULTIPLIER, SUM
  prod_t product_q;

  always_ff @(posedge clk_i) begin
    product_q <= (prod_t'(top_q) <<< (2 * CHUNK_W)) + (prod_t'(middle_q) <<< CHUNK_W)
               + prod_t'(low_q);
  end

  // ACCUMULATION
  // The rounding constant enters with the first product of each part.
  sum_t real_q;
  sum_t imag_q;

  always_ff @(posedge clk_i) begin
    if (real_load_i) begin
      real_q <= sum_t'(product_q) + ROUND;
    end else if (real_sub_i) begin
      real_q <= real_q - sum_t'(product_q);
    end
    if (imag_load_i) begin
      imag_q <= sum_t'(product_q) + ROUND;
    end else if (imag_add_i) begin
      imag_q <= imag_q + sum_t'(product_q);
    end
  end

  // ROUNDING AND SATURATION
  sample_t real_out_q;
  logic    real_saturated_q;

  always_ff @(posedge clk_i) begin
    if (real_round_i) begin
      real_out_q       <= limit(real_q);
      real_saturated_q <= !fits(real_q);
    end
  end

  assign re_o        = real_out_q;
  assign im_o        = limit(imag_q);
  assign saturated_o = real_saturated_q | !fits(imag_q);

endmodule
