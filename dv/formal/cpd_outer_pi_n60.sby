[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top cpd_outer_pi_formal -G N=60 -G F2=30 -G BANKS=2 cpd_pkg.sv cpd_outer_pi.sv cpd_outer_pi_perm.sv cpd_outer_pi_formal.sv
prep -top cpd_outer_pi_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/outer/cpd_outer_pi.sv
dv/formal/cpd_outer_pi_perm.sv
dv/formal/cpd_outer_pi_formal.sv
