+define+NEN_ASAP7_MACROS
-f dv/tb/code_fill/tb.f
-f rtl/common/sim/macros.f
