// Real-valued transform of a centrosymmetric snapshot.
module fg_rvt
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  fg_take_if.dst  take,
  fg_vec_if.src   vec
);

  localparam int unsigned K = N / 2;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [Y_W-1:0] y_t;

  // PAIR STAGE
  logic          pair_valid_q;
  logic          pair_first_q;
  logic          pair_last_q;
  logic          pair_bank_q;
  pair_t [K-1:0] re_diff_q;  // re[n] - re[n+K]
  pair_t [K-1:0] im_sum_q;  // im[n] + im[n+K]

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
      pair_bank_q  <= 1'b0;
    end else begin
      pair_valid_q <= take.valid;
      pair_first_q <= take.valid & take.first;
      pair_last_q  <= take.valid & take.last;
      pair_bank_q  <= take.valid ? take.bank : pair_bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take.valid) begin
      for (int n = 0; n < K; n++) begin
        re_diff_q[n] <= pair_t'(sample_t'(take.re[n])) - pair_t'(sample_t'(take.re[n+K]));
        im_sum_q[n]  <= pair_t'(sample_t'(take.im[n])) + pair_t'(sample_t'(take.im[n+K]));
      end
    end
  end

  // OUTPUT STAGE
  logic         out_valid_q;
  logic         out_first_q;
  logic         out_last_q;
  logic         out_bank_q;
  y_t   [N-1:0] y_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_bank_q  <= 1'b0;
    end else begin
      out_valid_q <= pair_valid_q;
      out_first_q <= pair_first_q;
      out_last_q  <= pair_last_q;
      out_bank_q  <= pair_bank_q;
    end
  end

  // The negated sum needs the 18th bit: both inputs at -32768 give +65536.
  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      for (int n = 0; n < K; n++) begin
        y_q[n]   <= y_t'(re_diff_q[n]);
        y_q[K+n] <= -y_t'(im_sum_q[n]);
      end
    end
  end

  assign vec.valid = out_valid_q;
  assign vec.y     = y_q;
  assign vec.first = out_first_q;
  assign vec.last  = out_last_q;
  assign vec.bank  = out_bank_q;

endmodule
