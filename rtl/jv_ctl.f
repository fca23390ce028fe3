+incdir+rtl/include
rtl/ctl/jv_ctl_bits.v
rtl/ctl/jv_ctl_check.v
rtl/ctl/jv_ctl_done.v
rtl/ctl/jv_ctl_queue.v
rtl/ctl/jv_ctl_refp.v
rtl/ctl/jv_ctl_regs.v
rtl/ctl/jv_ctl_seq.v
rtl/ctl/jv_ctl.v
