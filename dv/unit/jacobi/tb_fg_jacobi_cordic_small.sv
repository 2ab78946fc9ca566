// CORDIC testbench with the small build's five rotation units.
module tb_fg_jacobi_cordic_small;

  tb_fg_jacobi_cordic #(
      .UNITS    (5),
      .ROT_CASES("rot_u5.txt")
  ) u_tb ();

endmodule
