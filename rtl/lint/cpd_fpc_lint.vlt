// =============================================================================
// cpd_fpc_lint.vlt : Verilator lint waivers of the controller
// =============================================================================

`verilator_config

// The shared AXI4-Lite slave brings the decoder's packages, of which the
// controller uses only the bus widths and response codes.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cpd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctl/cpd_ctl_pkg.sv"

// The package holds the widths and the register map of every unit, so some
// are unused by any one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fpc/cpd_fpc_pkg.sv"

// Every unit takes the whole active set and the whole tick, and reads only
// its own fields of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/cpd_fpc_cent.sv" -match "*'i_tick'*"
