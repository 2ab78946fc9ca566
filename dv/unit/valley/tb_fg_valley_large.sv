// Search stage testbench at the large build's size.
module tb_fg_valley_large;
  tb_fg_valley #(
    .N           (16),
    .M_MAX       (6),
    .SPEC_II     (1),
    .PIPE_LATENCY(61),
    .POL_LATENCY (133),
    .BUILD       ("large")
  ) tb ();
endmodule
