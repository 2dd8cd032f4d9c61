+incdir+dv/common
-f rtl/nen_common.f
dv/tb/common_arb_rr/tb_arb_rr_checker.sv
dv/tb/common_arb_rr/tb_common_arb_rr.sv
--top-module tb_common_arb_rr
