// Covariance export cases at the large build's size.
module tb_fg_dma_export_large;
  tb_fg_dma_export #(
      .N    (16),
      .M_MAX(6)
  ) tb ();
endmodule
