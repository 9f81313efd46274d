// =============================================================================
// ctl.f : control unit sources in compile order
// =============================================================================

rtl/ctl/cpd_ctl_pkg.sv
rtl/ctl/cpd_ctl_timebase.sv
rtl/ctl/cpd_ctl_srst.sv
rtl/ctl/cpd_ctl_counters.sv
rtl/ctl/cpd_ctl_axil.sv
rtl/ctl/cpd_ctl_regs.sv
rtl/ctl/cpd_ctl_burst.sv
rtl/ctl/cpd_ctl_queue.sv
rtl/ctl/cpd_ctl_out.sv
rtl/ctl/cpd_ctl.sv
