-f rtl/jv_src.f
rtl/axi/jv_axi_fifo.v
rtl/axi/jv_axi_rd.v
rtl/axi/jv_axi_wr.v
rtl/axi/jv_axi.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_axi_mem.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_axi4_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_axi_chk.sv
dv/checkers/jv_src_chk.sv
dv/checkers/jv_ring_chk.sv
dv/tests/src/tb_src.sv
