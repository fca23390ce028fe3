+define+JV_ASAP7_MACROS
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
-f rtl/jv_ipre.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_ipre_chk.sv
dv/tests/ipre/tb_ipre.sv
