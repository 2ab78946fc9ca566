// Search stage testbench at the small build's size.
module tb_fg_valley_small;
  tb_fg_valley #(
    .N           (10),
    .M_MAX       (3),
    .SPEC_II     (2),
    .PIPE_LATENCY(65),
    .POL_LATENCY (135),
    .BUILD       ("small")
  ) tb ();
endmodule
