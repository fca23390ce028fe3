-f rtl/jv_fme.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_fme_chk.sv
dv/tests/fme/tb_fme.sv
