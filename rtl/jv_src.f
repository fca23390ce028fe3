+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/src/jv_src_fetch.v
rtl/src/jv_src_unpack.v
rtl/src/jv_src_assemble.v
rtl/src/jv_src_slot.v
rtl/src/jv_src_store.v
rtl/src/jv_src.v
