-f rtl/jv_ime.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/tests/ime/tb_ime.sv
