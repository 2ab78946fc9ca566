// Record buffer testbench at the large build's size.
module tb_fg_dma_large;
  tb_fg_dma #(
      .N    (16),
      .M_MAX(6)
  ) tb ();
endmodule
