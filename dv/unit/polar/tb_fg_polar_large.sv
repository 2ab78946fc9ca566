// Large build of the polarization unit testbench.
module tb_fg_polar_large;

  tb_fg_polar #(
      .N   (16),
      .NAME("large")
  ) u_tb ();

endmodule
