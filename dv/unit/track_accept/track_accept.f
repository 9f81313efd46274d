// =============================================================================
// track_accept.f : tracking accuracy testbench sources
// =============================================================================

rtl/pkg/cpd_pkg.sv
-f rtl/ingest/ingest.f
-f rtl/track/track.f
-f rtl/acq/acq.f
dv/unit/track_accept/tb_track_accept.sv
