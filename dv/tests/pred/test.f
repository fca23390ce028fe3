-f rtl/jv_pred.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_pred_chk.sv
dv/tests/pred/tb_pred.sv
