+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/ipre/jv_ipre_copy.v
rtl/ipre/jv_ipre_lines.v
rtl/ipre/jv_ipre_store.v
rtl/ipre/jv_ipre_seq.v
rtl/ipre/jv_ipre_subst.v
rtl/ipre/jv_ipre_refs.v
rtl/ipre/jv_ipre_form.v
rtl/ipre/jv_ipre_tile.v
rtl/ipre/jv_ipre_satd.v
rtl/ipre/jv_ipre_rank.v
rtl/ipre/jv_ipre_cand.v
rtl/ipre/jv_ipre.v
