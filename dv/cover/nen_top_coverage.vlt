`verilator_config

// The top-level build counts the points of the files that only it builds (rtl/top, rtl/regs) and the
// bound cover points. Every other RTL file is measured by its own unit tests, and instrumenting it here
// would more than double the C++ compile of this build.
coverage_off -file "rtl/acq/*"
coverage_off -file "rtl/code/*"
coverage_off -file "rtl/common/*"
coverage_off -file "rtl/dma/*"
coverage_off -file "rtl/epoch/*"
coverage_off -file "rtl/fe/*"
coverage_off -file "rtl/lane/*"
coverage_off -file "rtl/lock/*"
coverage_off -file "rtl/loop/*"
coverage_off -file "rtl/smem/*"
coverage_off -file "rtl/time/*"
coverage_off -file "rtl/nen_pkg.sv"
coverage_off -file "dv/common/*"
coverage_off -file "dv/gen/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/tb/*"
