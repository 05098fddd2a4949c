cm_cond_seed.v
cm_cond_rsqrt.v
cm_cond_scale.v
cm_cond_sum.v
cm_cond_psum.v
cm_cond_fl.v
cm_cond_norm.v
cm_cond_racc.v
cm_cond_vcol.v
cm_cond_rpow.v
cm_cond_res.v
cm_cond_rx.v
cm_cond_p1.v
cm_cond_p2.v
cm_cond_est.v
cm_cond_hbuf.v
cm_cond_pfifo.v
cm_cond_epow.v
cm_cond_smp.v
cm_cond.v
