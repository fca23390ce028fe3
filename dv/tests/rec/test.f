-f rtl/jv_rec.f
dv/checkers/jv_xfm_chk.sv
dv/checkers/jv_tpm_chk.sv
dv/checkers/jv_quant_chk.sv
dv/checkers/jv_x4_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_rec_chk.sv
dv/checkers/jv_rec_syntax_chk.sv
dv/tests/rec/tb_rec.sv
