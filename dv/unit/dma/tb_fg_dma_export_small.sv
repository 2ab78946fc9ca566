// Covariance export cases at the small build's size.
module tb_fg_dma_export_small;
  tb_fg_dma_export #(
      .N    (10),
      .M_MAX(3)
  ) tb ();
endmodule
