cm_ctl_regs.v
cm_ctl_gamma.v
cm_ctl_desc.v
cm_ctl_valid.v
cm_ctl_tab.v
cm_ctl_sched.v
cm_ctl_bank.v
cm_ctl_cq.v
cm_ctl.v
