../../../rtl/pkg/fg_pkg.sv
../../../rtl/rank/fg_rank_trig_pkg.sv
../../../rtl/if/fg_eig_if.sv
../../../rtl/if/fg_sub_if.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/common/fakeregfile_32x46.sv
../../../rtl/common/fakeregfile_64x64.sv
../../../rtl/common/fakeregfile_128x64.sv
../../../rtl/common/fakeregfile_model.sv
../../../rtl/common/fg_ram_1r1w_tile.sv
../../../rtl/common/fg_ram_1r1w.sv
../../../rtl/common/fg_overrun_queue.sv
../../../rtl/common/fg_recip.sv
../../../rtl/rank/fg_rank_trig.sv
../../../rtl/rank/fg_rank_recip.sv
../../../rtl/rank/fg_rank.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/rank/fg_rank_chk.sv
../../../rtl/common/fg_overrun_queue_chk.sv
../../../rtl/rank/fg_rank_recip_chk.sv
tb_fg_rank.sv
tb_fg_rank_small.sv
tb_fg_rank_large.sv
