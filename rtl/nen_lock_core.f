// top: nen_lock_core
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/loop/nen_loop_queue.sv
rtl/lock/nen_lock_front.sv
rtl/lock/nen_lock_update.sv
rtl/lock/nen_lock_post.sv
rtl/lock/nen_lock_core.sv
