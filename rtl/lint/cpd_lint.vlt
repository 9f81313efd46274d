// =============================================================================
// cpd_lint.vlt : Verilator lint waivers
// =============================================================================

`verilator_config
