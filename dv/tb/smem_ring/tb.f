--timing
-f rtl/nen_smem.f
dv/tb/smem_ring/tb_smem_ring.sv
--top-module tb_smem_ring
