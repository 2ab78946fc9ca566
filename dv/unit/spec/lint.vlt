`verilator_config
// The package and the interfaces serve every unit, and this testbench connects only two of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/fg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/fg_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*"
