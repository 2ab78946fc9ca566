// Jacobi testbench at the small build size.
module tb_fg_jacobi_small;

  tb_fg_jacobi #(
      .N    (10),
      .CASES("cases_n10.txt")
  ) u_tb ();

endmodule
