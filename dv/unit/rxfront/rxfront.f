rtl/pkg/cpd_pkg.sv
-f rtl/ingest/ingest.f
-f rtl/track/track.f
dv/unit/rxfront/cpd_rxfront_tb.sv
