rtl/cwbuf/cpd_cwbuf_hdr.sv
rtl/cwbuf/cpd_cwbuf_alloc.sv
rtl/cwbuf/cpd_cwbuf_fill.sv
rtl/cwbuf/cpd_cwbuf_rd.sv
rtl/cwbuf/cpd_cwbuf.sv
