../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_vec_if.sv
../../../rtl/if/fg_ctx_if.sv
../../../rtl/if/fg_mat_if.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/if/fg_export_if.sv
../../../rtl/common/fakeregfile_32x46.sv
../../../rtl/common/fakeregfile_64x64.sv
../../../rtl/common/fakeregfile_128x64.sv
../../../rtl/common/fakeregfile_model.sv
../../../rtl/common/fg_ram_1r1w_tile.sv
../../../rtl/common/fg_ram_1r1w.sv
../../../rtl/common/fg_overrun_queue.sv
../../../rtl/cov/fg_cov.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/cov/fg_cov_chk.sv
../../../rtl/common/fg_overrun_queue_chk.sv
tb_fg_cov.sv
tb_fg_cov_small.sv
tb_fg_cov_large.sv
