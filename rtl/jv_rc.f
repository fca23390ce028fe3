+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/rc/jv_rc_fifo.v
rtl/rc/jv_rc_qp.v
rtl/rc/jv_rc.v
