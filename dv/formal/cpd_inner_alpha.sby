[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_inner_alpha_formal cpd_pkg.sv cpd_ram_1r1w.sv cpd_inner_pkg.sv cpd_inner_engine.sv cpd_inner_schedule.sv cpd_inner.sv cpd_inner_alpha_formal.sv
prep -top cpd_inner_alpha_formal

[files]
rtl/pkg/cpd_pkg.sv
dv/formal/stub/cpd_ram_1r1w.sv
rtl/inner/cpd_inner_pkg.sv
dv/formal/stub/cpd_inner_engine.sv
rtl/inner/cpd_inner_schedule.sv
rtl/inner/cpd_inner.sv
dv/formal/cpd_inner_alpha_formal.sv
