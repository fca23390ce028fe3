+incdir+rtl/include
rtl/ctl/jv_ctl_regs.v
rtl/ctl/jv_ctl_check.v
rtl/ctl/jv_ctl_queue.v
rtl/ctl/jv_ctl_seq.v
rtl/ctl/jv_ctl_done.v
rtl/ctl/jv_ctl_bits.v
rtl/ctl/jv_ctl_refp.v
rtl/ctl/jv_ctl.v
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/bfm/jv_apb_master.sv
dv/checkers/jv_apb_chk.sv
dv/checkers/jv_ctl_chk.sv
dv/tests/ctl/tb_ctl.sv
