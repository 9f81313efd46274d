rtl/outer/cpd_outer_pkg.sv
rtl/outer/cpd_outer_pi.sv
rtl/outer/cpd_outer_engine.sv
rtl/outer/cpd_outer_schedule.sv
rtl/outer/cpd_outer.sv
