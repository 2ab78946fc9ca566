../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_beat_if.sv
../../../rtl/if/fg_cal_if.sv
../../../rtl/if/fg_couple_if.sv
../../../rtl/couple/fg_couple_channel.sv
../../../rtl/couple/fg_couple_sets.sv
../../../rtl/couple/fg_couple.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/couple/fg_couple_chk.sv
tb_fg_couple.sv
tb_fg_couple_large.sv
tb_fg_couple_small.sv
tb_fg_couple_reduced.sv
