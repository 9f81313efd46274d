// =============================================================================
// cpd_ram_tb.f : RAM wrapper testbench files
// =============================================================================

rtl/common/cpd_ram_sp.sv
rtl/common/cpd_ram_1r1w.sv
dv/unit/ram/cpd_ram_sp_check.sv
dv/unit/ram/cpd_ram_1r1w_check.sv
dv/unit/ram/cpd_ram_tb.sv
