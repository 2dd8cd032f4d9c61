rtl/nen_pkg.sv
rtl/acq/nen_acq_pkg.sv
dv/tb/acq_cfg/tb_acq_cfg.sv
--top-module tb_acq_cfg
