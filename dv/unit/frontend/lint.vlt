`verilator_config
// The testbench instantiates shared interfaces for the front end only, so
// members that belong to other units stay undriven or unread here, and so do
// package constants of the later stages.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*"
lint_off -rule UNDRIVEN -file "*/rtl/if/*"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/*"
