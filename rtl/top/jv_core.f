+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/common/jv_ram_sp.v
rtl/axi/jv_axi_fifo.v
rtl/axi/jv_axi_rd.v
rtl/axi/jv_axi_wr.v
rtl/axi/jv_axi.v
rtl/src/jv_src_slot.v
rtl/src/jv_src_store.v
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
rtl/xfm/jv_tpm.v
rtl/xfm/jv_xfm_b.v
rtl/xfm/jv_xfm_a.v
rtl/xfm/jv_xfm_r.v
rtl/xfm/jv_xfm_r2.v
rtl/xfm/jv_xfm_dst.v
rtl/xfm/jv_xfm_p.v
rtl/xfm/jv_xfm_core.v
rtl/xfm/jv_xfm.v
rtl/quant/jv_quant_param.v
rtl/quant/jv_quant_lane.v
rtl/quant/jv_quant_square.v
rtl/quant/jv_quant_est.v
rtl/quant/jv_quant.v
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
rtl/ime/jv_ime_bits.v
rtl/ime/jv_ime_coarse.v
rtl/ime/jv_ime_strip.v
rtl/ime/jv_ime_rows.v
rtl/ime/jv_ime_sad.v
rtl/ime/jv_ime_best.v
rtl/ime/jv_ime_imv.v
rtl/ime/jv_ime_refine.v
rtl/ime/jv_ime.v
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
rtl/pred/jv_pred_geom.v
rtl/pred/jv_pred_fetch.v
rtl/pred/jv_pred_eval.v
rtl/pred/jv_pred_sse.v
rtl/pred/jv_pred_score.v
rtl/pred/jv_pred_slots.v
rtl/pred/jv_pred.v
rtl/x4/jv_x4_kernel.v
rtl/x4/jv_x4_est.v
rtl/x4/jv_x4.v
rtl/rec/jv_rec_fifo.v
rtl/rec/jv_rec_regfifo.v
rtl/rec/jv_rec_ctl.v
rtl/rec/jv_rec_tu.v
rtl/rec/jv_rec_nb.v
rtl/rec/jv_rec_line.v
rtl/rec/jv_rec_src.v
rtl/rec/jv_rec_lane_ctl.v
rtl/rec/jv_rec_lane.v
rtl/rec/jv_rec_pred.v
rtl/rec/jv_rec_feed.v
rtl/rec/jv_rec_level.v
rtl/rec/jv_rec_out.v
rtl/rec/jv_rec_win.v
rtl/rec/jv_rec_mc_lane.v
rtl/rec/jv_rec_mc_filter.v
rtl/rec/jv_rec_mc_buf.v
rtl/rec/jv_rec_mc.v
rtl/rec/jv_rec_core.v
rtl/rec/jv_rec_syntax_fifo.v
rtl/rec/jv_rec_syntax_mpm.v
rtl/rec/jv_rec_syntax_gather.v
rtl/rec/jv_rec_syntax_form.v
rtl/rec/jv_rec_syntax_seq.v
rtl/rec/jv_rec_mv_list.v
rtl/rec/jv_rec_mv.v
rtl/rec/jv_rec_side.v
rtl/rec/jv_rec_syntax.v
rtl/rec/jv_rec.v
rtl/recw/jv_recw_fifo.v
rtl/recw/jv_recw_store.v
rtl/recw/jv_recw_addr.v
rtl/recw/jv_recw_beat.v
rtl/recw/jv_recw_side.v
rtl/recw/jv_recw.v
rtl/rc/jv_rc_fifo.v
rtl/rc/jv_rc_qp.v
rtl/rc/jv_rc.v
rtl/ctl/jv_ctl_regs.v
rtl/ctl/jv_ctl_check.v
rtl/ctl/jv_ctl_queue.v
rtl/ctl/jv_ctl_seq.v
rtl/ctl/jv_ctl_done.v
rtl/ctl/jv_ctl_bits.v
rtl/ctl/jv_ctl_refp.v
rtl/ctl/jv_ctl.v
rtl/top/jv_stat_join.v
rtl/top/jv_decide_sync.v
rtl/top/jv_decide_pred.v
rtl/top/jv_core.v
