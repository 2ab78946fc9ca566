// Small build of the steering and spectrum testbench.
module tb_fg_spec_small;

  tb_fg_spec #(
      .N      (10),
      .SPEC_II(2)
  ) u_tb ();

endmodule
