// Covariance unit testbench at the small build's size.
module tb_fg_cov_small;
  tb_fg_cov #(
    .N   (10),
    .MACS(14)
  ) tb ();
endmodule
