// =============================================================================
// cpd_tb_top_lines.vlt : line counters of the top-level simulators
// =============================================================================

`verilator_config

// Line and branch counters only on the units with one instance each. The
// SISO engines and the RAM wrappers are measured in their own testbenches,
// because counters on all their instances make the build too large.
coverage_off -file "rtl/*"
coverage_on -file "rtl/top/*"
coverage_on -file "rtl/dec/*"
coverage_on -file "rtl/ctl/*"
coverage_on -file "rtl/cwbuf/*"
coverage_on -file "rtl/chest/*"
