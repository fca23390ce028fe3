+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ram_sp.v
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/src/jv_src_slot.v
rtl/src/jv_src_store.v
rtl/stream/jv_stream_src_intake.v
rtl/stream/jv_stream_src_fill.v
rtl/stream/jv_stream_src_rows.v
rtl/stream/jv_stream_src_load.v
rtl/stream/jv_stream_src.v
