+incdir+rtl/include
-f rtl/jv_xfm.f
-f rtl/jv_quant.f
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/md/jv_md_fifo.v
rtl/md/jv_md_lambda.v
rtl/md/jv_md_store.v
rtl/md/jv_md_lines.v
rtl/md/jv_md_load.v
rtl/md/jv_md_rank.v
rtl/md/jv_md_seq.v
rtl/md/jv_md_tugen.v
rtl/md/jv_md_fill.v
rtl/md/jv_md_copy.v
rtl/md/jv_md_ref.v
rtl/md/jv_md_lane.v
rtl/md/jv_md_pred.v
rtl/md/jv_md_eval.v
rtl/md/jv_md_close.v
rtl/md/jv_md_nbr.v
rtl/md/jv_md_mvp.v
rtl/md/jv_md_score.v
rtl/md/jv_md.v
