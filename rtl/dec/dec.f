rtl/dec/cpd_llrmem.sv
rtl/dec/cpd_dbuf.sv
rtl/dec/cpd_seq.sv
