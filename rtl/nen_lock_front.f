// top: nen_lock_front
rtl/nen_pkg.sv
rtl/lock/nen_lock_front.sv
