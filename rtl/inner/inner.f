rtl/inner/cpd_inner_pkg.sv
rtl/inner/cpd_inner_branch.sv
rtl/inner/cpd_inner_recur.sv
rtl/inner/cpd_inner_ext.sv
rtl/inner/cpd_inner_engine.sv
rtl/inner/cpd_inner_schedule.sv
rtl/inner/cpd_inner.sv
