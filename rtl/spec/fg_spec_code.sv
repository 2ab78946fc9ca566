// Spectrum code from the determinant squares, scaled by 1/det G0.
module fg_spec_code
  import fg_pkg::*;
#(
    parameter  int unsigned D_W         = 46,
    parameter  int unsigned NUM_W       = 44,
    parameter  int unsigned NUM_MANT_W  = 19,
    parameter  int unsigned RECIP_TOP_W = 19,
    parameter  int unsigned CODE_EXP_W  = 10,
    parameter  bit          SHARE       = 1'b0,
    localparam int unsigned LATENCY     = spec_code_latency(NUM_MANT_W, RECIP_TOP_W, SHARE)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  logic signed [       D_W-1:0] det_i  [3],
    input  logic signed [CODE_EXP_W-1:0] exp_i,
    input  logic        [   RECIP_W-1:0] recip_i,
    output logic                         valid_o,
    output logic        [   PCODE_W-1:0] code_o
);

  localparam int unsigned NARROW_LATENCY = spec_mul_latency(NUM_MANT_W + 1, RECIP_TOP_W + 1, SHARE);
  localparam int unsigned NUM_RAW_W = D_W + 1;
  localparam int unsigned ZEROS_W = $clog2(NUM_W + 1);
  localparam int unsigned P_W = NUM_MANT_W + RECIP_TOP_W + 2;
  localparam logic signed [CODE_EXP_W-1:0] CODE_EXP_MIN = 1;
  localparam logic [PCODE_W-1:0] CODE_MIN = {PCODE_EXP_W'(1), PCODE_FRAC_W'(0)};

  if (LATENCY != 3 + NARROW_LATENCY + 1) begin : g_latency_match
    $error("fg_spec_code: spec_code_latency() does not match the pipeline");
  end

  logic                         num_raw_valid_q;
  logic signed [ NUM_RAW_W-1:0] num_raw_q;
  logic                         num_valid_q;
  logic        [     NUM_W-1:0] num_q;
  logic        [   ZEROS_W-1:0] num_zeros_q;
  logic signed [CODE_EXP_W-1:0] exp_num;
  logic                         mant_valid_q;
  logic signed [  NUM_MANT_W:0] mant_q          [1];
  logic signed [CODE_EXP_W-1:0] exp_b_q;
  logic signed [CODE_EXP_W-1:0] exp_b_late;
  logic signed [ RECIP_TOP_W:0] recip_top       [1];
  logic signed [       P_W-1:0] p_prod          [1];
  logic                         p_valid;
  logic signed [CODE_EXP_W-1:0] code_exp;
  logic                         code_zero;
  logic                         code_low;
  logic        [   PCODE_W-1:0] code;
  logic                         code_valid_q;
  logic        [   PCODE_W-1:0] code_q;

  // NUMERATOR
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      num_raw_valid_q <= 1'b0;
      num_valid_q     <= 1'b0;
      mant_valid_q    <= 1'b0;
    end else begin
      num_raw_valid_q <= valid_i;
      num_valid_q     <= num_raw_valid_q;
      mant_valid_q    <= num_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    num_raw_q <= ((NUM_RAW_W'(det_i[0]) - NUM_RAW_W'(det_i[1])) >>> 2) - NUM_RAW_W'(det_i[2]);
  end

  // A negative numerator comes from rounding where det A is near zero or A is indefinite, and is
  // clamped to zero. The count is taken from the unclamped value in parallel and is unused then.
  always_ff @(posedge clk_i) begin
    if (num_raw_q < 0) begin
      num_q <= '0;
    end else begin
      num_q <= NUM_W'(num_raw_q);
    end
    num_zeros_q <= ZEROS_W'(leading_zeros(64'(num_raw_q), NUM_W));
  end

  fg_spec_delay #(
      .W    (CODE_EXP_W),
      .DEPTH(2)
  ) u_exp_delay (
      .clk_i(clk_i),
      .d_i  (exp_i),
      .q_o  (exp_num)
  );

  // MANTISSA
  always_ff @(posedge clk_i) begin
    if (num_valid_q) begin
      mant_q[0] <= {1'b0, NUM_MANT_W'((num_q << num_zeros_q) >> (NUM_W - NUM_MANT_W))};
      exp_b_q   <= exp_num - CODE_EXP_W'(num_zeros_q);
    end
  end

  // SCALE BY 1/det G0
  assign recip_top[0] = {1'b0, recip_i[RECIP_W-1-:RECIP_TOP_W]};

  logic unused_recip;
  assign unused_recip = ^recip_i[RECIP_W-RECIP_TOP_W-1:0];

  fg_spec_mul_bank #(
      .COUNT (1),
      .A_W   (NUM_MANT_W + 1),
      .B_W   (RECIP_TOP_W + 1),
      .DROP  (0),
      .SQUARE(1'b0),
      .SHARE (SHARE)
  ) u_p_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mant_valid_q),
      .a_i    (mant_q),
      .b_i    (recip_top),
      .valid_o(p_valid),
      .p_o    (p_prod)
  );

  fg_spec_delay #(
      .W    (CODE_EXP_W),
      .DEPTH(NARROW_LATENCY)
  ) u_exp_b_delay (
      .clk_i(clk_i),
      .d_i  (exp_b_q),
      .q_o  (exp_b_late)
  );

  // CODE
  // The product of two mantissas with top bit 18 has its top bit at 36 or 37, and is zero only for
  // a zero numerator. The fraction is cut from the bits below the top bit.
  assign code_exp  = exp_b_late + (p_prod[0][P_W-3] ? CODE_EXP_W'(P_W - 3) : CODE_EXP_W'(P_W - 4));
  assign code_zero = !p_prod[0][P_W-3] && !p_prod[0][P_W-4];
  assign code_low  = code_exp < CODE_EXP_MIN;

  // A nonzero P below 2^-159 (noise form, every W within a few LSB of zero) takes the smallest
  // nonzero code. Cutting its exponent to 8 bits would wrap it to a large code.
  always_comb begin
    if (code_zero) begin
      code = '0;
    end else if (code_low) begin
      code = CODE_MIN;
    end else if (p_prod[0][P_W-3]) begin
      code = {code_exp[PCODE_EXP_W-1:0], p_prod[0][P_W-4-:PCODE_FRAC_W]};
    end else begin
      code = {code_exp[PCODE_EXP_W-1:0], p_prod[0][P_W-5-:PCODE_FRAC_W]};
    end
  end

  // OUTPUT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
    end else begin
      code_valid_q <= p_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_valid) begin
      code_q <= code;
    end
  end

  assign valid_o = code_valid_q;
  assign code_o  = code_q;

endmodule
