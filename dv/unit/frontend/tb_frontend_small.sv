// Front-end testbench, small build.
module tb_frontend_small;
  tb_frontend #(
    .N    (10),
    .M_MAX(3)
  ) u_tb ();
endmodule
