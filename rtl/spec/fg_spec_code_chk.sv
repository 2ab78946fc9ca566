// Exponent range and low clamp of the spectrum code.
module fg_spec_code_chk
  import fg_pkg::*;
#(
    parameter int unsigned CODE_EXP_W = 10
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         code_valid,
    input logic                         code_zero,
    input logic signed [CODE_EXP_W-1:0] code_exponent,
    input logic        [   PCODE_W-1:0] code
);

  localparam logic [PCODE_W-1:0] CODE_MIN = {PCODE_EXP_W'(1), PCODE_FRAC_W'(0)};

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  // CODE RANGE
  // The code exponent must not pass 255 before it is cut to 8 bits.
  assert property (@(posedge clk_i) disable iff (off)
                   code_valid && !code_zero |-> code_exponent <= 255)
  else $error("spectrum code exponent %0d above 255", $sampled(code_exponent));

  // LOW CLAMP
  assert property (@(posedge clk_i) disable iff (off)
                   code_valid && !code_zero && code_exponent < 1 |-> code == CODE_MIN)
  else $error("low code %08h for exponent %0d", $sampled(code), $sampled(code_exponent));

  assert property (@(posedge clk_i) disable iff (off)
                   code_valid && !code_zero |-> code >= CODE_MIN)
  else $error("nonzero spectrum value has code %08h", $sampled(code));

endmodule

bind fg_spec_code fg_spec_code_chk #(
    .CODE_EXP_W(CODE_EXP_W)
) u_spec_code_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .code_valid   (p_valid),
    .code_zero    (code_zero),
    .code_exponent(code_exp),
    .code         (code)
);
