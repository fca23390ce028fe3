-f rtl/jv_xfm.f
dv/checkers/jv_xfm_chk.sv
dv/checkers/jv_tpm_chk.sv
dv/tests/xfm/tb_xfm.sv
