[tasks]
prove
frame

[options]
timeout 900
prove: mode prove
prove: depth 3
frame: mode prove

[engines]
prove: smtbmc yices
frame: abc pdr

[script]
prove: read_slang -I . cm_rst_stage.v cm_ram_2p.v cm_recip.v cm_rsqrt.v cm_chol_mul.v cm_chol_dot.v cm_chol_stage.v cm_chol_collect.v cm_chol_entry.v cm_chol_factor.v cm_chol.v cm_formal_chol.sv --top cm_formal_chol
frame: read_slang -I . cm_rst_stage.v cm_fifo.v cm_gram_cell.v cm_gram.v cm_formal_chol_frame.sv --top cm_formal_chol_frame
prove: prep -top cm_formal_chol
frame: prep -top cm_formal_chol_frame
prove: cutpoint w:u_chol.fail_now
flatten
memory_map
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_chol.vh
../rtl/include/cm_seed_tab.vh
../rtl/include/cm_gram.vh
../rtl/common/cm_fifo.v
../rtl/common/cm_ram_2p.v
../rtl/common/cm_recip.v
../rtl/common/cm_rsqrt.v
../rtl/chol/cm_chol_mul.v
../rtl/chol/cm_chol_dot.v
../rtl/chol/cm_chol_stage.v
../rtl/chol/cm_chol_collect.v
../rtl/chol/cm_chol_entry.v
../rtl/chol/cm_chol_factor.v
../rtl/chol/cm_chol.v
../rtl/gram/cm_gram_cell.v
../rtl/gram/cm_gram.v
cm_formal_chol.sv
cm_formal_chol_frame.sv
