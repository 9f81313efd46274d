// =============================================================================
// cpd_top.f : cpd_top sources in compile order
// =============================================================================

rtl/pkg/cpd_pkg.sv
rtl/common/cpd_maxstar.sv
rtl/common/cpd_ram_sp.sv
rtl/common/cpd_ram_1r1w.sv

-f rtl/ingest/ingest.f
-f rtl/acq/acq.f
-f rtl/track/track.f
-f rtl/chest/chest.f
-f rtl/cwbuf/cwbuf.f
-f rtl/inner/inner.f
-f rtl/outer/outer.f
-f rtl/dec/dec.f
-f rtl/ctl/ctl.f
-f rtl/top/top.f
