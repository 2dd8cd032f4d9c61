+incdir+dv/common
+define+NEN_ASAP7_MACROS
-f rtl/nen_acq_fft.f
-f rtl/common/sim/macros.f
dv/model/nen_model_acq_dpi.sv
dv/model/nen_model_acq.c
dv/model/nen_model_acq_dpi.c
dv/tb/acq_fft/acq_fft_ref.c
dv/tb/acq_fft/tb_acq_fft_engine.sv
dv/tb/acq_fft/tb_acq_fft.sv
--top-module tb_acq_fft
