../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_mat_if.sv
../../../rtl/if/fg_eig_if.sv
../../../rtl/if/fg_stat_if.sv
../../../rtl/jacobi/fg_jacobi_vect.sv
../../../rtl/jacobi/fg_jacobi_rot.sv
../../../rtl/jacobi/fg_jacobi_unit.sv
../../../rtl/jacobi/fg_jacobi_ctrl.sv
../../../rtl/jacobi/fg_jacobi.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/jacobi/fg_jacobi_chk.sv
../../../rtl/jacobi/fg_jacobi_vect_chk.sv
tb_fg_jacobi.sv
tb_fg_jacobi_large.sv
tb_fg_jacobi_small.sv
tb_fg_jacobi_cordic.sv
tb_fg_jacobi_cordic_small.sv
tb_fg_jacobi_cordic_large.sv
