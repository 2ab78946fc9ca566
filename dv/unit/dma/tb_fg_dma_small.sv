// Record buffer testbench at the small build's size.
module tb_fg_dma_small;
  tb_fg_dma #(
      .N    (10),
      .M_MAX(3)
  ) tb ();
endmodule
