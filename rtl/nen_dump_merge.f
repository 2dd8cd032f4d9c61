// top: nen_dump_merge
rtl/nen_pkg.sv
rtl/common/nen_arb_rr.sv
rtl/lane/nen_dump_merge.sv
