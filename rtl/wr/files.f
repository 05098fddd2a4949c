cm_wr_burst.v
cm_wr_axi.v
cm_wr_stage.v
cm_wr_pack.v
cm_wr_sched.v
cm_wr_img.v
cm_wr_chunk.v
cm_wr_tp.v
cm_wr_zf.v
cm_wr_rpt.v
cm_wr_sum.v
cm_wr_cqe.v
cm_wr_alloc.v
cm_wr_ctx.v
cm_wr.v
