[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_solve_store.v cm_solve_source.v cm_formal_solve_hbuf.sv --top cm_formal_solve_hbuf
cover: read_slang -D COVER -I . cm_solve_store.v cm_solve_source.v cm_formal_solve_hbuf.sv --top cm_formal_solve_hbuf
prep -top cm_formal_solve_hbuf
flatten
memory_map
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_solve.vh
../rtl/solve/cm_solve_store.v
../rtl/solve/cm_solve_source.v
cm_formal_solve_hbuf.sv
