// top: nen_lock_post
rtl/nen_pkg.sv
rtl/lock/nen_lock_post.sv
