-f rtl/jv_md.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_xfm_chk.sv
dv/checkers/jv_quant_chk.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_md_chk.sv
dv/tests/md/tb_md_pred.sv
dv/tests/md/tb_md.sv
