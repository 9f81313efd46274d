[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cpd_dbuf_own_formal cpd_pkg.sv cpd_ctl_pkg.sv cpd_ram_1r1w.sv cpd_seq.sv cpd_dbuf.sv cpd_ctl_out.sv cpd_dbuf_own_formal.sv
prep -top cpd_dbuf_own_formal
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl/pkg/cpd_pkg.sv
rtl/ctl/cpd_ctl_pkg.sv
dv/formal/stub/cpd_ram_1r1w.sv
rtl/dec/cpd_seq.sv
rtl/dec/cpd_dbuf.sv
rtl/ctl/cpd_ctl_out.sv
dv/formal/cpd_dbuf_own_formal.sv
