-f rtl/jv_x4.f
dv/checkers/jv_x4_chk.sv
dv/tests/x4/tb_x4.sv
