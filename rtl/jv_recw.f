+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/recw/jv_recw_fifo.v
rtl/recw/jv_recw_store.v
rtl/recw/jv_recw_addr.v
rtl/recw/jv_recw_beat.v
rtl/recw/jv_recw_side.v
rtl/recw/jv_recw.v
