[tasks]
prove
columns
columns_long

[options]
prove: timeout 900
columns: timeout 900
columns_long: timeout 3600
prove: mode prove
prove: depth 4
columns: mode bmc
columns: depth 80
columns_long: mode bmc
columns_long: depth 110

[engines]
prove: smtbmc yices
columns: abc bmc3
columns_long: abc bmc3

[script]
prove: read_slang -I . cm_rst_stage.v cm_fifo.v cm_recip.v cm_chol_mul.v cm_chol_dot.v cm_solve_stage.v cm_solve_scalar_gain.v cm_solve_scalar_ratio.v cm_solve_scalar_llr.v cm_solve_scalar.v cm_solve_store.v cm_solve_source.v cm_solve_inverse.v cm_solve.v cm_formal_solve.sv --top cm_formal_solve
columns: read_slang -I . cm_rst_stage.v -D COLUMN_CHECK cm_fifo.v cm_recip.v cm_chol_mul.v cm_chol_dot.v cm_solve_stage.v cm_solve_scalar_gain.v cm_solve_scalar_ratio.v cm_solve_scalar_llr.v cm_solve_scalar.v cm_solve_store.v cm_solve_source.v cm_solve_inverse.v cm_solve.v cm_formal_solve.sv --top cm_formal_solve
columns_long: read_slang -I . cm_rst_stage.v -D COLUMN_CHECK cm_fifo.v cm_recip.v cm_chol_mul.v cm_chol_dot.v cm_solve_stage.v cm_solve_scalar_gain.v cm_solve_scalar_ratio.v cm_solve_scalar_llr.v cm_solve_scalar.v cm_solve_store.v cm_solve_source.v cm_solve_inverse.v cm_solve.v cm_formal_solve.sv --top cm_formal_solve
prep -top cm_formal_solve
cutpoint cm_solve_scalar cm_chol_mul cm_chol_dot cm_recip
flatten
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_solve.vh
../rtl/include/cm_seed_tab.vh
../rtl/include/cm_chol.vh
../rtl/common/cm_fifo.v
../rtl/common/cm_recip.v
../rtl/chol/cm_chol_mul.v
../rtl/chol/cm_chol_dot.v
../rtl/solve/cm_solve_stage.v
../rtl/solve/cm_solve_scalar_gain.v
../rtl/solve/cm_solve_scalar_ratio.v
../rtl/solve/cm_solve_scalar_llr.v
../rtl/solve/cm_solve_scalar.v
../rtl/solve/cm_solve_store.v
../rtl/solve/cm_solve_source.v
../rtl/solve/cm_solve_inverse.v
../rtl/solve/cm_solve.v
cm_formal_solve.sv
