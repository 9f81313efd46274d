// =============================================================================
// regs_tb.f : controller register unit testbench sources
// =============================================================================

rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_counters.sv
rtl/fpc/cpd_fpc_stats.sv
rtl/fpc/cpd_fpc_regs.sv
dv/fpc/unit/regs/cpd_fpc_regs_tb.sv
