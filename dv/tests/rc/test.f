+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/rc/jv_rc_fifo.v
rtl/rc/jv_rc_qp.v
rtl/rc/jv_rc.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_rc_chk.sv
dv/tests/rc/tb_rc.sv
