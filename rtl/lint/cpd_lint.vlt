// =============================================================================
// cpd_lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// The shared package also holds burst format and code constants that only the
// model and the testbench read, so some are unused by any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cpd_pkg.sv"
