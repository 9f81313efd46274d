// =============================================================================
// cpd_fpc_lint.vlt : Verilator lint waivers of the controller
// =============================================================================

`verilator_config

// The shared AXI4-Lite slave brings the decoder's packages, of which the
// controller uses only the bus widths and response codes.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cpd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctl/cpd_ctl_pkg.sv"

// Every unit takes the whole active loop set and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/fpc/*" -match "*i_cfg*"
