[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top cpd_ctl_axil_formal cpd_pkg.sv cpd_ctl_pkg.sv cpd_ctl_axil.sv cpd_ctl_axil_formal.sv
prep -top cpd_ctl_axil_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/ctl/cpd_ctl_pkg.sv
rtl/ctl/cpd_ctl_axil.sv
dv/formal/cpd_ctl_axil_formal.sv
