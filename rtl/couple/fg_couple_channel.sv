// One output channel of the coupling correction, one row of C times the beat.
module fg_couple_channel
  import fg_pkg::*;
#(
  parameter  int unsigned N     = 16,
  localparam int unsigned LANES = (N + 3) / 4
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   start_i,     // rotation phase 0 of a beat
  input  logic [         1:0]                    phase_i,
  input  logic [   LANES-1:0][1:0][SAMPLE_W-1:0] lane_i,      // channel 4 j + phase_i, [0] real
  input  logic [       N-1:0][1:0][  COEF_W-1:0] row_i,       // active c_mn, [0] real
  output logic [SAMPLE_W-1:0]                    re_o,
  output logic [SAMPLE_W-1:0]                    im_o,
  output logic                                   saturated_o
);

  localparam int unsigned PHASES = 4;
  localparam int unsigned TREE_INPUTS = 4;  // lanes of the largest build
  localparam int unsigned CHUNK_W = SAMPLE_W / 2;  // sample bits per partial product
  localparam int unsigned PART_W = COEF_W + CHUNK_W + 1;
  localparam int unsigned PROD_W = COEF_W + SAMPLE_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned TREE_W = PAIR_W + 1;
  localparam int unsigned SUM_W = TREE_W + 2;
  localparam int unsigned SHIFT = COEF_FRAC;
  localparam int unsigned HEAD_W = SUM_W - SHIFT - SAMPLE_W + 1;  // bits that must agree
  localparam int unsigned ACCUMULATE = 6;  // operand stage to the first accumulation

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [TREE_W-1:0] tree_t;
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

  // CONTROL
  logic [ACCUMULATE:1] start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[ACCUMULATE-1:1], start_i};
    end
  end

  // OPERANDS
  // Coefficient n = 4 j + phase of lane j. Columns beyond N are zero.
  logic [PHASES*LANES-1:0][1:0][COEF_W-1:0] row_padded;

  always_comb begin
    row_padded = '0;
    row_padded[N-1:0] = row_i;
  end

  sample_t [LANES-1:0][1:0] sample_q;
  coef_t   [LANES-1:0][1:0] coef_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LANES; j++) begin
      for (int part = 0; part < 2; part++) begin
        sample_q[j][part] <= lane_i[j][part];
        coef_q[j][part]   <= row_padded[PHASES*j+int'(phase_i)][part];
      end
    end
  end

  // MULTIPLIERS, PARTIAL PRODUCTS
  // Product [c][s] is coefficient part c times sample part s. The sample is
  // cut into an unsigned low chunk and a signed high chunk.
  part_t [LANES-1:0][1:0][1:0] low_q;
  part_t [LANES-1:0][1:0][1:0] high_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LANES; j++) begin
      for (int c = 0; c < 2; c++) begin
        for (int s = 0; s < 2; s++) begin
          low_q[j][c][s] <= part_t'(coef_q[j][c]) * part_t'($signed(
              {1'b0, sample_q[j][s][CHUNK_W-1:0]}
          ));
          high_q[j][c][s] <= part_t'(coef_q[j][c]) * part_t'($signed(
              sample_q[j][s][SAMPLE_W-1-:CHUNK_W]
          ));
        end
      end
    end
  end

  // MULTIPLIERS, SUM
  prod_t [LANES-1:0][1:0][1:0] product_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LANES; j++) begin
      for (int c = 0; c < 2; c++) begin
        for (int s = 0; s < 2; s++) begin
          product_q[j][c][s] <= (prod_t'(high_q[j][c][s]) <<< CHUNK_W) + prod_t'(low_q[j][c][s]);
        end
      end
    end
  end

  // COMPLEX PRODUCTS
  term_t [TREE_INPUTS-1:0][1:0] term_q;

  always_ff @(posedge clk_i) begin
    term_q <= '0;
    for (int j = 0; j < LANES; j++) begin
      term_q[j][0] <= term_t'(product_q[j][0][0]) - term_t'(product_q[j][1][1]);
      term_q[j][1] <= term_t'(product_q[j][0][1]) + term_t'(product_q[j][1][0]);
    end
  end

  // ADDER TREE
  pair_t [1:0][1:0] pair_q;
  tree_t [1:0]      tree_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      for (int part = 0; part < 2; part++) begin
        pair_q[k][part] <= pair_t'(term_q[2*k][part]) + pair_t'(term_q[2*k+1][part]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 2; part++) begin
      tree_q[part] <= tree_t'(pair_q[0][part]) + tree_t'(pair_q[1][part]);
    end
  end

  // ACCUMULATION
  // The rounding constant enters with the first phase of each beat.
  sum_t [1:0] sum_q;

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 2; part++) begin
      sum_q[part] <= (start_q[ACCUMULATE] ? ROUND : sum_q[part]) + sum_t'(tree_q[part]);
    end
  end

  // ROUNDING AND SATURATION
  sample_t [1:0] out_q;
  logic          saturated_q;

  always_ff @(posedge clk_i) begin
    for (int part = 0; part < 2; part++) begin
      out_q[part] <= limit(sum_q[part]);
    end
    saturated_q <= !fits(sum_q[0]) || !fits(sum_q[1]);
  end

  assign re_o        = out_q[0];
  assign im_o        = out_q[1];
  assign saturated_o = saturated_q;

endmodule
