// Large build of the steering and spectrum testbench.
module tb_fg_spec_large;

  tb_fg_spec #(
      .N      (16),
      .SPEC_II(1)
  ) u_tb ();

endmodule
