[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_take_formal cpd_pkg.sv cpd_seq.sv cpd_take_formal.sv
prep -top cpd_take_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/dec/cpd_seq.sv
dv/formal/cpd_take_formal.sv
