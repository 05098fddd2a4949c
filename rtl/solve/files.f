cm_solve_stage.v
cm_solve_scalar.v
cm_solve.v
