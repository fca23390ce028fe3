+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ram_sp.v
rtl/common/jv_busy.v
rtl/md/jv_md_lambda.v
rtl/fme/jv_fme_filter.v
rtl/fme/jv_fme_weight.v
rtl/fme/jv_fme_interp.v
rtl/fme/jv_fme_satd.v
rtl/fme/jv_fme_cost.v
rtl/fme/jv_fme_decide.v
rtl/fme/jv_fme_eval.v
rtl/fme/jv_fme_fetch.v
rtl/fme/jv_fme_src.v
rtl/fme/jv_fme_seq.v
rtl/fme/jv_fme.v
rtl/fme/jv_fme_chroma_filter.v
rtl/fme/jv_fme_chroma.v
