[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_fpc_axil_formal cpd_pkg.sv cpd_ctl_pkg.sv cpd_ctl_axil.sv cpd_fpc_pkg.sv cpd_fpc_counters.sv cpd_fpc_stats.sv cpd_fpc_regs.sv cpd_fpc_axil_formal.sv
prep -top cpd_fpc_axil_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/ctl/cpd_ctl_pkg.sv
rtl/ctl/cpd_ctl_axil.sv
rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_counters.sv
rtl/fpc/cpd_fpc_stats.sv
rtl/fpc/cpd_fpc_regs.sv
dv/formal/cpd_fpc_axil_formal.sv
