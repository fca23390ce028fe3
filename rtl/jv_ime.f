+incdir+rtl/include
rtl/common/jv_ring.v
rtl/common/jv_busy.v
rtl/md/jv_md_lambda.v
rtl/ime/jv_ime_bits.v
rtl/ime/jv_ime_coarse.v
rtl/ime/jv_ime_strip.v
rtl/ime/jv_ime_rows.v
rtl/ime/jv_ime_sad.v
rtl/ime/jv_ime_best.v
rtl/ime/jv_ime_imv.v
rtl/ime/jv_ime_refine.v
rtl/ime/jv_ime.v
