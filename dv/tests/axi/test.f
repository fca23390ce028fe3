-f rtl/jv_axi.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_axi_mem.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_axi4_chk.sv
dv/checkers/jv_axi_chk.sv
dv/tests/axi/tb_axi.sv
