+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ram_sp.v
rtl/rec/jv_rec_syntax_fifo.v
rtl/rec/jv_rec_syntax_mpm.v
rtl/rec/jv_rec_syntax_gather.v
rtl/rec/jv_rec_syntax_form.v
rtl/rec/jv_rec_syntax_seq.v
rtl/rec/jv_rec_mv_list.v
rtl/rec/jv_rec_mv.v
rtl/rec/jv_rec_side.v
rtl/rec/jv_rec_syntax.v
