+incdir+rtl/include
rtl/common/jv_ram_sp.v
rtl/xfm/jv_tpm.v
rtl/xfm/jv_xfm_b.v
rtl/xfm/jv_xfm_a.v
rtl/xfm/jv_xfm_r.v
rtl/xfm/jv_xfm_r2.v
rtl/xfm/jv_xfm_dst.v
rtl/xfm/jv_xfm_p.v
rtl/xfm/jv_xfm_core.v
rtl/xfm/jv_xfm.v
