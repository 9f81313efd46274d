// =============================================================================
// ctl_tb.f : control unit testbench sources
// =============================================================================

rtl/pkg/cpd_pkg.sv
-f rtl/ctl/ctl.f
dv/unit/ctl/cpd_ctl_tb_pkg.sv
dv/unit/ctl/cpd_ctl_axil_bfm.sv
dv/unit/ctl/cpd_ctl_axis_sink.sv
dv/unit/ctl/cpd_ctl_dec_stub.sv
dv/unit/ctl/cpd_ctl_tb.sv
