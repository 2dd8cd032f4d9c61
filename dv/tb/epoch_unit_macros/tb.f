+define+NEN_ASAP7_MACROS
-f dv/tb/epoch_unit/tb.f
-f rtl/common/sim/macros.f
