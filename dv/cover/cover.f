dv/cover/nen_acq_cover.sv
dv/cover/nen_top_cover.sv
