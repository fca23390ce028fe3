// Control checker on jv_ctl
bind jv_ctl jv_ctl_chk u_ctl_chk (
    .*,
    .irq_status(u_regs.irq_status_reg),
    .irq_enable(u_regs.irq_enable_reg)
);
