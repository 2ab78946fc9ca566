// Exponent range of the spectrum code.
module fg_spec_code_chk #(
    parameter int unsigned CODE_EXP_W = 10
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         code_valid,
    input logic                         code_zero,
    input logic signed [CODE_EXP_W-1:0] code_exponent
);

  // CODE RANGE
  // The code exponent must land in 1 to 255 before it is cut to 8 bits.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   code_valid && !code_zero |-> code_exponent >= 1 && code_exponent <= 255)
  else $error("spectrum code exponent %0d outside 1 to 255", code_exponent);

endmodule

bind fg_spec_code fg_spec_code_chk #(
    .CODE_EXP_W(CODE_EXP_W)
) u_spec_code_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .code_valid   (p_valid),
    .code_zero    (code_zero),
    .code_exponent(code_exp)
);
