rtl/common/sim/fakeram7_2048x39.sv
rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_64x256.sv
rtl/common/sim/fakeram_256x128.sv
rtl/common/sim/fakeram_256x64.sv
rtl/common/sim/fakeram_512x8.sv
rtl/common/sim/fakeregfile_128x64.sv
rtl/common/sim/fakeregfile_32x46.sv
rtl/common/sim/fakeregfile_64x64.sv
