`verilator_config
// The dwell context travels whole from stage to stage, and each unit reads
// only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fg_sub_if.sv" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/fg_pkg.sv" -match "*'ctx'*"
// The record buffer tells completions apart by the port they arrive on. The
// kind field is carried for the checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fg_cmpl_if.sv" -match "*'kind'*"
// Ring slots are 256-byte aligned, so the low byte of the ring base is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fg_cfg_if.sv" -match "*'ring_base'*"
// The pencil interface states the fraction bits of its terms, which its
// reader takes as a fixed offset of the shift.
lint_off -rule UNUSEDPARAM -file "*rtl/if/fg_pencil_if.sv" -match "*'TERM_FRAC'*"
