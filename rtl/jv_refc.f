+incdir+rtl/include
rtl/common/jv_ram_sp.v
rtl/common/jv_ram_1r1w.v
rtl/refc/jv_refc_geom.v
rtl/refc/jv_refc_fetch.v
rtl/refc/jv_refc_recv.v
rtl/refc/jv_refc_pad.v
rtl/refc/jv_refc_own.v
rtl/refc/jv_refc_port.v
rtl/refc/jv_refc_slot.v
rtl/refc/jv_refc_read.v
rtl/refc/jv_refc_fill.v
rtl/refc/jv_refc_store.v
rtl/refc/jv_refc.v
