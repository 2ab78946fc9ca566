// Synthesis top of the real-valued transform with its interfaces as plain ports.
module fg_rvt_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic clk_i,
  input logic rst_ni,
  // take
  input logic take_valid_i,
  input logic [N-1:0][SAMPLE_W-1:0] take_re_i,
  input logic [N-1:0][SAMPLE_W-1:0] take_im_i,
  input logic take_first_i,
  input logic take_last_i,
  input logic take_bank_i,
  // vec
  output logic vec_valid_o,
  output logic [N-1:0][Y_W-1:0] vec_y_o,
  output logic vec_first_o,
  output logic vec_last_o,
  output logic vec_bank_o
);

  // INTERFACES
  fg_take_if #(.N(N)) take ();
  fg_vec_if #(.N(N)) vec ();

  // PORTS
  assign take.valid = take_valid_i;
  assign take.re = take_re_i;
  assign take.im = take_im_i;
  assign take.first = take_first_i;
  assign take.last = take_last_i;
  assign take.bank = take_bank_i;

  assign vec_valid_o = vec.valid;
  assign vec_y_o = vec.y;
  assign vec_first_o = vec.first;
  assign vec_last_o = vec.last;
  assign vec_bank_o = vec.bank;

  // UNIT
  fg_rvt #(
    .N(N)
  ) u_rvt (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .take(take),
    .vec(vec)
  );

endmodule
