+define+NEN_ASAP7_MACROS
-f dv/tb/code_ram/tb.f
-f rtl/common/sim/macros.f
