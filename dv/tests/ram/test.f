+define+JV_ASAP7_MACROS
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
rtl/common/jv_ram_1r1w.v
dv/tests/ram/tb_ram.sv
