-f rtl/jv_refc.f
rtl/axi/jv_axi_fifo.v
rtl/axi/jv_axi_rd.v
rtl/axi/jv_axi_wr.v
rtl/axi/jv_axi.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_axi_mem.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_axi4_chk.sv
dv/checkers/jv_axi_chk.sv
dv/checkers/jv_refc_chk.sv
dv/tests/refc/tb_refc.sv
