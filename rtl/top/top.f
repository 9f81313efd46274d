// =============================================================================
// top.f : top level sources
// =============================================================================

rtl/top/cpd_top.sv
