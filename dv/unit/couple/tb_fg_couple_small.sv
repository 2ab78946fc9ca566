// Coupling correction testbench at the small build's size.
module tb_fg_couple_small;
  tb_fg_couple #(.N(10)) tb ();
endmodule
