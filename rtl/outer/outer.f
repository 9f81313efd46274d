rtl/outer/cpd_outer.sv
