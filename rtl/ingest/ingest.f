rtl/ingest/cpd_ingest_pkg.sv
rtl/ingest/cpd_ingest_pack.sv
rtl/ingest/cpd_ingest.sv
