// =============================================================================
// cpd_fpc_lint.vlt : controller lint waivers
// =============================================================================

`verilator_config

// The package holds the widths and register map of every unit, so any one
// unit leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/fpc/cpd_fpc_pkg.sv"

// Every unit takes the whole active set and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_*.sv" -match "Bits of signal are not used: 'i_cfg'*"
