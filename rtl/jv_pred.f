+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/fme/jv_fme_filter.v
rtl/fme/jv_fme_weight.v
rtl/fme/jv_fme_interp.v
rtl/fme/jv_fme_chroma_filter.v
rtl/fme/jv_fme_chroma.v
rtl/fme/jv_fme_satd.v
rtl/pred/jv_pred_geom.v
rtl/pred/jv_pred_fetch.v
rtl/pred/jv_pred_eval.v
rtl/pred/jv_pred_sse.v
rtl/pred/jv_pred_score.v
rtl/pred/jv_pred_slots.v
rtl/pred/jv_pred.v
