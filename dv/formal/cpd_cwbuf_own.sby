[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL --top cpd_cwbuf_formal cpd_pkg.sv cpd_ram_sp.sv cpd_cwbuf_hdr.sv cpd_cwbuf_alloc.sv cpd_cwbuf_fill.sv cpd_cwbuf_rd.sv cpd_cwbuf.sv cpd_cwbuf_formal.sv
prep -top cpd_cwbuf_formal

[files]
rtl/pkg/cpd_pkg.sv
dv/formal/stub/cpd_ram_sp.sv
rtl/cwbuf/cpd_cwbuf_hdr.sv
rtl/cwbuf/cpd_cwbuf_alloc.sv
rtl/cwbuf/cpd_cwbuf_fill.sv
rtl/cwbuf/cpd_cwbuf_rd.sv
rtl/cwbuf/cpd_cwbuf.sv
dv/formal/cpd_cwbuf_formal.sv
