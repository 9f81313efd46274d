rtl/inner/cpd_inner.sv
