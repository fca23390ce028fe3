-f rtl/jv_quant.f
dv/checkers/jv_quant_chk.sv
dv/tests/quant/tb_quant.sv
