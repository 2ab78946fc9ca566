// Layout top of one W column of the spectrum unit at sixteen elements.
module fg_spec_wcol16_wrap
  import fg_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned SPEC_II = 1,
    localparam int unsigned K = N / 2,
    localparam int unsigned PROD_W = 2 * VEC_W,
    localparam int unsigned W_LEVELS = $clog2(2 * K),
    localparam int unsigned W_SUM_W = PROD_W + W_LEVELS
) (
    input logic clk_i,
    input logic rst_ni,
    // steer
    input logic steer_valid_i,
    input logic [K-1:0][VEC_W-1:0] steer_c_i,
    input logic [K-1:0][VEC_W-1:0] steer_s_i,
    // sub
    input logic [K-1:0][3:0][VEC_W-1:0] sub_col_i,  // one column of the subspace
    // w
    output logic w_valid_o,
    output logic [1:0][W_SUM_W-1:0] w_sum_o
);

  localparam bit SHARE = SPEC_II > 1;
  localparam int unsigned COUNT = 4 * K;

  // INPUT REGISTERS
  // The operands load on valid only, as the column's copy of c and s does in
  // the full unit.
  logic in_valid_q;
  logic signed [VEC_W-1:0] c_q[K];
  logic signed [VEC_W-1:0] s_q[K];
  logic [K-1:0][3:0][VEC_W-1:0] col_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= steer_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (steer_valid_i) begin
      for (int element = 0; element < K; element++) begin
        c_q[element] <= steer_c_i[element];
        s_q[element] <= steer_s_i[element];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    col_q <= sub_col_i;
  end

  // W PRODUCTS
  // Index (half, trig, element), the column's slice of the full bank.
  logic signed [VEC_W-1:0] w_a[COUNT];
  logic signed [VEC_W-1:0] w_b[COUNT];
  logic signed [PROD_W-1:0] w_prod[COUNT];
  logic w_prod_valid;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int trig = 0; trig < 2; trig++) begin
        for (int element = 0; element < K; element++) begin
          w_a[(half*2+trig)*K+element] = trig == 0 ? c_q[element] : s_q[element];
          w_b[(half*2+trig)*K+element] = col_q[element][2*trig+half];
        end
      end
    end
  end

  fg_spec_mul_bank #(
      .COUNT(COUNT),
      .A_W(VEC_W),
      .B_W(VEC_W),
      .DROP(0),
      .SQUARE(1'b0),
      .SHARE(SHARE)
  ) u_w_bank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(in_valid_q),
      .a_i(w_a),
      .b_i(w_b),
      .valid_o(w_prod_valid),
      .p_o(w_prod)
  );

  // W SUMS
  for (genvar half = 0; half < 2; half++) begin : g_w_half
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
        .sum_o(w_sum_o[half])
    );
  end

  fg_spec_strobe #(
      .DEPTH(W_LEVELS)
  ) u_w_strobe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(w_prod_valid),
      .q_o(w_valid_o)
  );

endmodule
