-f rtl/jv_ipre.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_ipre_chk.sv
dv/tests/ipre/tb_ipre.sv
