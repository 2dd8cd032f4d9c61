-f rtl/nen_acq.f
dv/common/nen_axil_host.sv
dv/common/nen_ring_port_model.sv
dv/common/nen_code_ram_model.sv
dv/tb/acq_search/tb_acq_search.sv
