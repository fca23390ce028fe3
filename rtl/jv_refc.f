+incdir+rtl/include
rtl/common/jv_ram_sp.v
rtl/refc/jv_refc_geom.v
rtl/refc/jv_refc_fetch.v
rtl/refc/jv_refc_recv.v
rtl/refc/jv_refc_pad.v
rtl/refc/jv_refc_own.v
rtl/refc/jv_refc_port.v
rtl/refc/jv_refc_store.v
rtl/refc/jv_refc.v
