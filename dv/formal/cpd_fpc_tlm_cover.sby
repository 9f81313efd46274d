[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_fpc_tlm_formal cpd_fpc_pkg.sv cpd_ram_1r1w.sv cpd_fpc_tlm_fifo.sv cpd_fpc_out.sv cpd_fpc_tlm_formal.sv
prep -top cpd_fpc_tlm_formal

[files]
rtl/fpc/cpd_fpc_pkg.sv
rtl/common/cpd_ram_1r1w.sv
rtl/fpc/cpd_fpc_tlm_fifo.sv
rtl/fpc/cpd_fpc_out.sv
dv/formal/cpd_fpc_tlm_formal.sv
