// Ranking unit testbench at the small build's size.
module tb_fg_rank_small;
  tb_fg_rank #(
    .N    (10),
    .M_MAX(3)
  ) tb ();
endmodule
