[options]
mode cover
depth 90

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_fpc_mode_formal cpd_fpc_pkg.sv cpd_fpc_spiral.sv cpd_fpc_mode.sv cpd_fpc_mode_formal.sv
prep -top cpd_fpc_mode_formal

[files]
rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_spiral.sv
rtl/fpc/cpd_fpc_mode.sv
dv/formal/cpd_fpc_mode_formal.sv
