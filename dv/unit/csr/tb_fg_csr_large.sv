// Register block testbench at the large build's size.
module tb_fg_csr_large;
  tb_fg_csr #(
      .N                    (16),
      .M_MAX                (6),
      .RECENTRE_ALONG_RESET (63),
      .RECENTRE_ACROSS_RESET(7)
  ) tb ();
endmodule
