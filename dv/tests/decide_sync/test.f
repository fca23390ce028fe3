+incdir+rtl/include
rtl/top/jv_decide_sync.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/tests/decide_sync/tb_decide_sync.sv
