+incdir+rtl/include
rtl/common/jv_ram_sp.v
rtl/xfm/jv_tpm.v
dv/checkers/jv_tpm_chk.sv
dv/tests/tpm/tb_tpm.sv
