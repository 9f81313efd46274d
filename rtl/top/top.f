rtl/top/cpd_top.sv
