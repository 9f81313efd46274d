// =============================================================================
// acq_tb.f : acquisition testbench sources
// =============================================================================

rtl/pkg/cpd_pkg.sv
-f rtl/ingest/ingest.f
-f rtl/track/track.f
-f rtl/acq/acq.f
dv/unit/acq/tb_acq.sv
