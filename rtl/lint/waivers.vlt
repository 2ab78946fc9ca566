`verilator_config
// The spectrum dump path is not built yet, so its settings are not read.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/fg_cfg_if.sv" -match "*dump_*"
