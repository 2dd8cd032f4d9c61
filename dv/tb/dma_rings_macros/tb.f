+define+NEN_ASAP7_MACROS
-f dv/tb/dma_rings/tb.f
-f rtl/common/sim/macros.f
