rtl/track/cpd_track.sv
