// Coupling correction testbench at the size of the reduced layout.
module tb_fg_couple_reduced;
  tb_fg_couple #(.N(6)) tb ();
endmodule
