+incdir+rtl/include
rtl/common/jv_ring.v
