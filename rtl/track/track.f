rtl/track/cpd_track_loop.sv
rtl/track/cpd_track.sv
