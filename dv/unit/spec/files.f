../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_sub_if.sv
../../../rtl/if/fg_point_if.sv
../../../rtl/if/fg_steer_if.sv
../../../rtl/if/fg_pval_if.sv
../../../rtl/if/fg_pencil_if.sv
../../../rtl/steer/fg_steer_table_pkg.sv
../../../rtl/steer/fg_steer_angle.sv
../../../rtl/steer/fg_steer_phase.sv
../../../rtl/steer/fg_steer.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/steer/fg_steer_chk.sv
../../../rtl/spec/fg_spec_delay.sv
../../../rtl/spec/fg_spec_strobe.sv
../../../rtl/spec/fg_spec_mul.sv
../../../rtl/spec/fg_spec_mul_wide.sv
../../../rtl/spec/fg_spec_mul_bank.sv
../../../rtl/spec/fg_spec_sum.sv
../../../rtl/spec/fg_spec_wcol.sv
../../../rtl/spec/fg_spec_code.sv
../../../rtl/spec/fg_spec.sv
../../../rtl/spec/fg_spec_chk.sv
../../../rtl/spec/fg_spec_code_chk.sv
tb_fg_spec.sv
tb_fg_spec_large.sv
tb_fg_spec_small.sv
