+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ram_sp.v
rtl/common/jv_busy.v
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
