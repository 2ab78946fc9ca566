// One column of W from the steering terms and one folded subspace column.
module fg_spec_wcol
  import fg_pkg::*;
#(
    parameter int unsigned K = 8,
    parameter bit SHARE = 1'b0,
    localparam int unsigned PROD_W = VEC_W + COL_W,
    localparam int unsigned W_SUM_W = PROD_W + $clog2(2 * K)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            valid_i,
    input  logic        [      K-1:0][VEC_W-1:0]            c_i,
    input  logic        [      K-1:0][VEC_W-1:0]            s_i,
    input  logic        [      K-1:0][      3:0][COL_W-1:0] col_i,
    output logic                                            valid_o,
    output logic signed [W_SUM_W-1:0]                       w_o    [2]
);

  localparam int unsigned W_LEVELS = $clog2(2 * K);
  localparam int unsigned COUNT = 4 * K;
  localparam int unsigned LATENCY = 1 + spec_mul_latency_at(
      COL_W, VEC_W, SHARE, SPEC_COLUMN_SINGLE_W
  ) + W_LEVELS;

  if (LATENCY != spec_wcol_latency(K, SHARE)) begin : g_latency_match
    $error("fg_spec_wcol: spec_wcol_latency() does not match the pipeline");
  end

  logic                                     in_valid_q;
  logic signed [ VEC_W-1:0]                 c_q          [    K];
  logic signed [ VEC_W-1:0]                 s_q          [    K];
  logic        [     K-1:0][3:0][COL_W-1:0] col_q;
  logic signed [ COL_W-1:0]                 w_a          [COUNT];
  logic signed [ VEC_W-1:0]                 w_b          [COUNT];
  logic signed [PROD_W-1:0]                 w_prod       [COUNT];
  logic                                     w_prod_valid;

  // INPUT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  // The steering terms load on valid only, so they hold while a shared multiplier takes its second
  // product. Each column keeps its own copy to hold the fan-out to its multipliers.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int element = 0; element < K; element++) begin
        c_q[element] <= c_i[element];
        s_q[element] <= s_i[element];
      end
    end
  end

  // The column holds still through stage B, and the steering unit delays the first point well
  // past this register.
  always_ff @(posedge clk_i) begin
    col_q <= col_i;
  end

  // PRODUCTS
  // Index (half, trig, element): half 0 feeds W0, half 1 feeds W1, and the products of a shared
  // multiplier are the two halves of one trig and element, which have the same c or s operand.
  // The column value is the first operand, so that the narrower c or s is cut into chunks.
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int trig = 0; trig < 2; trig++) begin
        for (int element = 0; element < K; element++) begin
          w_a[(half*2+trig)*K+element] = col_q[element][2*trig+half];
          w_b[(half*2+trig)*K+element] = trig == 0 ? c_q[element] : s_q[element];
        end
      end
    end
  end

  // The column value stays whole, so each product keeps two stages.
  fg_spec_mul_bank #(
      .COUNT   (COUNT),
      .A_W     (COL_W),
      .B_W     (VEC_W),
      .DROP    (0),
      .SQUARE  (1'b0),
      .SHARE   (SHARE),
      .SINGLE_W(SPEC_COLUMN_SINGLE_W)
  ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .a_i    (w_a),
      .b_i    (w_b),
      .valid_o(w_prod_valid),
      .p_o    (w_prod)
  );

  // SUMS
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic signed [PROD_W-1:0] terms[2*K];

    for (genvar trig = 0; trig < 2; trig++) begin : g_trig
      for (genvar element = 0; element < K; element++) begin : g_element
        assign terms[trig*K+element] = w_prod[(half*2+trig)*K+element];
      end
    end

    fg_spec_sum #(
        .COUNT(2 * K),
        .IN_W (PROD_W)
    ) u_sum (
        .clk_i(clk_i),
        .x_i  (terms),
        .sum_o(w_o[half])
    );
  end

  fg_spec_strobe #(
      .DEPTH(W_LEVELS)
  ) u_strobe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (w_prod_valid),
      .q_o   (valid_o)
  );

endmodule
