// CORDIC testbench with the large build's eight rotation units.
module tb_fg_jacobi_cordic_large;

  tb_fg_jacobi_cordic #(
      .UNITS    (8),
      .ROT_CASES("rot_u8.txt")
  ) u_tb ();

endmodule
