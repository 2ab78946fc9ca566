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

  // PLACEHOLDER OUTPUTS
  assign vec.valid = '0;
  assign vec.y = '0;
  assign vec.first = '0;
  assign vec.last = '0;
  assign vec.bank = '0;

endmodule
