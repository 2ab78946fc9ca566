// Port checker of the direction finder, bound to the synthesized large build.
bind fg_doa_large fg_doa_chk #(
  .N    (16),
  .M_MAX(6)
) u_doa_chk (.*);
