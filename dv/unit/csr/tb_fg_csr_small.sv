// Register block testbench at the small build's size.
module tb_fg_csr_small;
  tb_fg_csr #(
      .N                    (10),
      .M_MAX                (3),
      .RECENTRE_ALONG_RESET (33),
      .RECENTRE_ACROSS_RESET(5)
  ) tb ();
endmodule
