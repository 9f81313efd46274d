// =============================================================================
// law_tb.f : control law testbench sources
// =============================================================================

rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_mac.sv
rtl/fpc/cpd_fpc_drive.sv
rtl/fpc/cpd_fpc_law.sv
dv/unit/law/tb_law.sv
