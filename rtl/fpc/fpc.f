// =============================================================================
// fpc.f : fine-pointing controller sources in compile order
// =============================================================================

// shared AXI4-Lite slave and the packages it reads
rtl/pkg/cpd_pkg.sv
rtl/ctl/cpd_ctl_pkg.sv
rtl/ctl/cpd_ctl_axil.sv

// library modules
rtl/common/cpd_ram_1r1w.sv

rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_front.sv
rtl/fpc/cpd_fpc_seed_pkg.sv
rtl/fpc/cpd_fpc_cent.sv
rtl/fpc/cpd_fpc_mac.sv
rtl/fpc/cpd_fpc_drive.sv
rtl/fpc/cpd_fpc_law.sv
rtl/fpc/cpd_fpc_spiral.sv
rtl/fpc/cpd_fpc_mode.sv
rtl/fpc/cpd_fpc_tlm_fifo.sv
rtl/fpc/cpd_fpc_out.sv
rtl/fpc/cpd_fpc_counters.sv
rtl/fpc/cpd_fpc_stats.sv
rtl/fpc/cpd_fpc_regs.sv
rtl/fpc/cpd_fpc_top.sv
