[tasks]
prove
cover
frame

[options]
timeout 900
prove: mode prove
prove: depth 2
frame: mode prove
frame: depth 2
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_rst_stage.v cm_fifo.v cm_recip.v cm_chol_mul.v cm_chol_dot.v cm_solve_stage.v cm_solve_scalar_gain.v cm_solve_scalar_ratio.v cm_solve_scalar_llr.v cm_solve_scalar.v cm_solve_store.v cm_solve_source.v cm_solve_inverse.v cm_solve.v cm_formal_solve_retire.sv --top cm_formal_solve_retire
cover: read_slang -D COVER -I . cm_rst_stage.v cm_fifo.v cm_recip.v cm_chol_mul.v cm_chol_dot.v cm_solve_stage.v cm_solve_scalar_gain.v cm_solve_scalar_ratio.v cm_solve_scalar_llr.v cm_solve_scalar.v cm_solve_store.v cm_solve_source.v cm_solve_inverse.v cm_solve.v cm_formal_solve_retire.sv --top cm_formal_solve_retire
frame: read_slang -I . cm_rst_stage.v cm_solve_store.v cm_formal_solve_frame.sv --top cm_formal_solve_frame
prove: prep -top cm_formal_solve_retire
cover: prep -top cm_formal_solve_retire
frame: prep -top cm_formal_solve_frame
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
cm_formal_solve_retire.sv
cm_formal_solve_frame.sv
