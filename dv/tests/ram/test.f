+define+JV_ASAP7_MACROS
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeram7_128x64.v
dv/macros/fakeram7_256x32.v
dv/macros/fakeram7_256x34.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ram_sp.v
dv/tests/ram/tb_ram.sv
