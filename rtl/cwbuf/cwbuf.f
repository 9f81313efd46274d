rtl/cwbuf/cpd_cwbuf.sv
