[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top cpd_ingest_formal cpd_pkg.sv cpd_ingest_pkg.sv cpd_track_loop.sv cpd_track.sv cpd_ingest_pack.sv cpd_ingest.sv cpd_ingest_formal.sv
chformal -remove c:a_no_overflow c:a_guard_once
setundef -undriven -anyseq
prep -top cpd_ingest_formal

[files]
rtl/pkg/cpd_pkg.sv
rtl/ingest/cpd_ingest_pkg.sv
dv/formal/stub/cpd_track_loop.sv
rtl/track/cpd_track.sv
rtl/ingest/cpd_ingest_pack.sv
rtl/ingest/cpd_ingest.sv
dv/formal/cpd_ingest_formal.sv
