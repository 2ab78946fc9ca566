../../../rtl/pkg/fg_pkg.sv
../../../rtl/polar/fg_polar_pkg.sv
../../../rtl/if/fg_sub_if.sv
../../../rtl/if/fg_pencil_if.sv
../../../rtl/if/fg_pol_if.sv
../../../rtl/spec/fg_spec_delay.sv
../../../rtl/spec/fg_spec_strobe.sv
../../../rtl/spec/fg_spec_mul.sv
../../../rtl/spec/fg_spec_mul_wide.sv
../../../rtl/common/fg_recip.sv
../../../rtl/polar/fg_polar_vector.sv
../../../rtl/polar/fg_polar_trig.sv
../../../rtl/polar/fg_polar_sqrt.sv
../../../rtl/polar/fg_polar_setup.sv
../../../rtl/polar/fg_polar.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/polar/fg_polar_chk.sv
tb_fg_polar.sv
tb_fg_polar_large.sv
tb_fg_polar_small.sv
