// =============================================================================
// acq.f : cpd_acq sources in compile order
// =============================================================================

rtl/acq/cpd_acq_pkg.sv
rtl/acq/cpd_acq_fold.sv
rtl/acq/cpd_acq_peak.sv
rtl/acq/cpd_acq_sync.sv
rtl/acq/cpd_acq.sv
