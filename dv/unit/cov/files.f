../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_vec_if.sv
../../../rtl/if/fg_ctx_if.sv
../../../rtl/if/fg_mat_if.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/cov/fg_cov.sv
../../../rtl/cov/fg_cov_chk.sv
tb_fg_cov.sv
tb_fg_cov_small.sv
tb_fg_cov_large.sv
