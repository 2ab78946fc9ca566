../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_sub_if.sv
../../../rtl/if/fg_point_if.sv
../../../rtl/if/fg_pval_if.sv
../../../rtl/if/fg_pol_if.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/if/fg_dump_if.sv
../../../rtl/if/fg_stat_if.sv
../../../rtl/valley/fg_valley_list.sv
../../../rtl/valley/fg_valley_min.sv
../../../rtl/valley/fg_valley_scan.sv
../../../rtl/valley/fg_valley_merge.sv
../../../rtl/valley/fg_valley_seeds.sv
../../../rtl/valley/fg_valley_plan.sv
../../../rtl/valley/fg_valley_record.sv
../../../rtl/valley/fg_valley.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/valley/fg_valley_chk.sv
tb_fg_valley.sv
tb_fg_valley_small.sv
tb_fg_valley_large.sv
