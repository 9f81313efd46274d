[options]
mode prove
depth 2

[engines]
smtbmc --syn bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top cpd_ctl_order_formal cpd_pkg.sv cpd_ctl_pkg.sv cpd_ctl_queue.sv cpd_ctl_out.sv cpd_ctl_order_formal.sv
prep -top cpd_ctl_order_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/ctl/cpd_ctl_pkg.sv
rtl/ctl/cpd_ctl_queue.sv
rtl/ctl/cpd_ctl_out.sv
dv/formal/cpd_ctl_order_formal.sv
