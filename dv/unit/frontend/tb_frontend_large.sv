// Front-end testbench, large build.
module tb_frontend_large;
  tb_frontend #(
    .N    (16),
    .M_MAX(6)
  ) u_tb ();
endmodule
