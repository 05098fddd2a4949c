cm_chol_stage.v
cm_chol_collect.v
cm_chol.v
