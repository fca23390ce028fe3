-f rtl/jv_ime.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_ime_chk.sv
dv/tests/ime/tb_ime.sv
