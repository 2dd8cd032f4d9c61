+define+NEN_ASAP7_MACROS
-f dv/tb/acq_small/tb.f
-f rtl/common/sim/macros.f
