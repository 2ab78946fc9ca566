`verilator_config
// A unit testbench reads only part of the shared package and interfaces.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/fg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/fg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*.sv"
