-f rtl/jv_rec_syntax.f
dv/checkers/jv_rec_syntax_chk.sv
dv/tests/rec_syntax/tb_rec_syntax.sv
