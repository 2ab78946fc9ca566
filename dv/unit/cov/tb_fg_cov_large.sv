// Covariance unit testbench at the large build's size.
module tb_fg_cov_large;
  tb_fg_cov #(
    .N   (16),
    .MACS(34)
  ) tb ();
endmodule
