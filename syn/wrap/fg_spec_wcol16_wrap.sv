// Layout top of one W column of the spectrum unit at sixteen elements.
module fg_spec_wcol16_wrap
  import fg_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned SPEC_II = 1,
    localparam int unsigned K = N / 2,
    localparam int unsigned W_SUM_W = VEC_W + COL_W + $clog2(2 * K)
) (
    input logic clk_i,
    input logic rst_ni,
    // steer
    input logic steer_valid_i,
    input logic [K-1:0][VEC_W-1:0] steer_c_i,
    input logic [K-1:0][VEC_W-1:0] steer_s_i,
    // sub
    input logic [K-1:0][3:0][COL_W-1:0] sub_col_i,  // one column of the subspace
    // w
    output logic w_valid_o,
    output logic [1:0][W_SUM_W-1:0] w_sum_o
);

  // COLUMN
  // The column registers its own inputs, as each column does in the full unit.
  logic signed [W_SUM_W-1:0] w_sum[2];

  fg_spec_wcol #(
      .K    (K),
      .SHARE(SPEC_II > 1)
  ) u_wcol (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(steer_valid_i),
      .c_i    (steer_c_i),
      .s_i    (steer_s_i),
      .col_i  (sub_col_i),
      .valid_o(w_valid_o),
      .w_o    (w_sum)
  );

  assign w_sum_o[0] = w_sum[0];
  assign w_sum_o[1] = w_sum[1];

endmodule
