// top: nen_corr
rtl/nen_pkg.sv
rtl/lane/nen_corr_track.sv
rtl/lane/nen_corr_taps.sv
rtl/lane/nen_corr.sv
