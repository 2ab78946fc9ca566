// Jacobi testbench at the large build size.
module tb_fg_jacobi_large;

  tb_fg_jacobi #(
      .N    (16),
      .CASES("cases_n16.txt")
  ) u_tb ();

endmodule
