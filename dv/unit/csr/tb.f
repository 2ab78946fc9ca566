../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_axil_if.sv
../../../rtl/if/fg_push_if.sv
../../../rtl/if/fg_time_if.sv
../../../rtl/if/fg_cfg_if.sv
../../../rtl/if/fg_beat_if.sv
../../../rtl/if/fg_cal_if.sv
../../../rtl/if/fg_couple_if.sv
../../../rtl/if/fg_stat_if.sv
../../../rtl/csr/fg_csr_pkg.sv
../../../rtl/couple/fg_couple_channel.sv
../../../rtl/couple/fg_couple_sets.sv
../../../rtl/couple/fg_couple.sv
../../../rtl/csr/fg_csr_sets.sv
../../../rtl/csr/fg_csr.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/csr/fg_csr_chk.sv
../../../rtl/couple/fg_couple_chk.sv
fg_axil_master.sv
tb_fg_csr.sv
tb_fg_csr_small.sv
tb_fg_csr_large.sv
