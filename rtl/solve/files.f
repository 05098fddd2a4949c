cm_solve_stage.v
cm_solve_scalar_gain.v
cm_solve_scalar_ratio.v
cm_solve_scalar_llr.v
cm_solve_scalar.v
cm_solve_store.v
cm_solve_source.v
cm_solve_inverse.v
cm_solve.v
