+define+NEN_ASAP7_MACROS
-f dv/tb/lane/tb.f
-f rtl/common/sim/macros.f
