+define+JV_ASAP7_MACROS
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_32x46.v
-f rtl/jv_axi.f
rtl/common/jv_ring.v
rtl/recw/jv_recw_fifo.v
rtl/recw/jv_recw_store.v
rtl/recw/jv_recw_addr.v
rtl/recw/jv_recw_beat.v
rtl/recw/jv_recw_side.v
rtl/recw/jv_recw.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_axi_mem.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_recw_chk.sv
dv/tests/recw/tb_recw.sv
