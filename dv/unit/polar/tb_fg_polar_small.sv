// Small build of the polarization unit testbench.
module tb_fg_polar_small;

  tb_fg_polar #(
      .N   (10),
      .NAME("small")
  ) u_tb ();

endmodule
