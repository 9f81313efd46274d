// =============================================================================
// cpd_fpc_lint.vlt : Verilator lint waivers of the controller
// =============================================================================

`verilator_config

// Every unit takes the whole active set and the whole tick, and reads only
// its own fields of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_cent.sv" -match "*'i_tick'*"

// The package holds the widths and the register map of every unit, so some
// are unused by any one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fpc/cpd_fpc_pkg.sv"
