rtl/fpc/cpd_fpc_pkg.sv
rtl/common/cpd_ram_1r1w.sv
rtl/fpc/cpd_fpc_spiral.sv
rtl/fpc/cpd_fpc_mode.sv
rtl/fpc/cpd_fpc_tlm_fifo.sv
rtl/fpc/cpd_fpc_out.sv
dv/fpc/unit/mode/cpd_fpc_mode_tb.sv
