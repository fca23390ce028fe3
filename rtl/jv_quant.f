+incdir+rtl/include
rtl/quant/jv_quant_param.v
rtl/quant/jv_quant_lane.v
rtl/quant/jv_quant_square.v
rtl/quant/jv_quant_est.v
rtl/quant/jv_quant.v
