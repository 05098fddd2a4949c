cm_fetch_rdm.v
cm_fetch_split.v
cm_fetch_ring.v
cm_fetch_plan.v
cm_fetch_drd.v
cm_fetch_clip.v
cm_fetch_smp_out.v
cm_fetch_est_out.v
cm_fetch_ctx.v
cm_fetch_mgr.v
cm_fetch.v
