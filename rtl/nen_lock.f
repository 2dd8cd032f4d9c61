// top: nen_lock
rtl/nen_pkg.sv
rtl/common/nen_ram_pkg.sv
rtl/common/nen_ram_1r1w.sv
rtl/common/nen_clk_inv.sv
rtl/loop/nen_loop_queue.sv
rtl/regs/nen_regs_axil.sv
rtl/lock/nen_lock_front.sv
rtl/lock/nen_lock_update.sv
rtl/lock/nen_lock_post.sv
rtl/lock/nen_lock_core.sv
rtl/lock/nen_lock_regs.sv
rtl/lock/nen_lock.sv
