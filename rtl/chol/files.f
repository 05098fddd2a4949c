cm_chol_mul.v
cm_chol_dot.v
cm_chol_stage.v
cm_chol_collect.v
cm_chol_entry.v
cm_chol_factor.v
cm_chol.v
