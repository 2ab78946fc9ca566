// Testbench top of the small build.
module fg_tb_small;
  fg_tb #(
    .N    (10),
    .M_MAX(3)
  ) u_tb ();
endmodule
