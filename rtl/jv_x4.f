+incdir+rtl/include
rtl/quant/jv_quant_param.v
rtl/quant/jv_quant_lane.v
rtl/x4/jv_x4_kernel.v
rtl/quant/jv_quant_square.v
rtl/x4/jv_x4_est.v
rtl/x4/jv_x4.v
