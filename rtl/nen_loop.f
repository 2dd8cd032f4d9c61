// top: nen_loop
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_sp.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/loop/nen_loop_pkg.sv
rtl/loop/nen_loop_norm.sv
rtl/loop/nen_loop_cordic.sv
rtl/loop/nen_loop_mul.sv
rtl/loop/nen_loop_add64.sv
rtl/loop/nen_loop_queue.sv
rtl/loop/nen_loop_input.sv
rtl/loop/nen_loop_disc.sv
rtl/loop/nen_loop_filter.sv
rtl/loop/nen_loop.sv
