// Testbench top of the large build.
module fg_tb_large;
  fg_tb #(
    .N    (16),
    .M_MAX(6)
  ) u_tb ();
endmodule
