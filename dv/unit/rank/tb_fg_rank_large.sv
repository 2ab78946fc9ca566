// Ranking unit testbench at the large build's size.
module tb_fg_rank_large;
  tb_fg_rank #(
    .N    (16),
    .M_MAX(6)
  ) tb ();
endmodule
