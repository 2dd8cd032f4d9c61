+define+NEN_ASAP7_MACROS
-f dv/tb/smem_ring/tb.f
-f rtl/common/sim/macros.f
