// Coupling correction testbench at the large build's size.
module tb_fg_couple_large;
  tb_fg_couple #(.N(16)) tb ();
endmodule
