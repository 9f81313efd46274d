[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS --top cpd_ingest_flow_formal cpd_pkg.sv cpd_ingest_pkg.sv cpd_ingest_pack.sv cpd_ingest.sv cpd_ingest_flow_formal.sv
setundef -undriven -anyseq
prep -top cpd_ingest_flow_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/ingest/cpd_ingest_pkg.sv
rtl/ingest/cpd_ingest_pack.sv
rtl/ingest/cpd_ingest.sv
dv/formal/cpd_ingest_flow_formal.sv
