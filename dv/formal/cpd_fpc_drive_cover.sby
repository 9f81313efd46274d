[options]
mode cover
depth 45

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FPC_COVER --top cpd_fpc_drive_formal cpd_fpc_pkg.sv cpd_fpc_mac.sv cpd_fpc_drive.sv cpd_fpc_law.sv cpd_fpc_drive_formal.sv
prep -top cpd_fpc_drive_formal

[files]
rtl/fpc/cpd_fpc_pkg.sv
rtl/fpc/cpd_fpc_mac.sv
rtl/fpc/cpd_fpc_drive.sv
rtl/fpc/cpd_fpc_law.sv
dv/formal/cpd_fpc_drive_formal.sv
