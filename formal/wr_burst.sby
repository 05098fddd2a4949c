[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 34

[engines]
smtbmc yices

[script]
prove: read_slang cm_wr_burst.v cm_formal_burst.sv --top cm_formal_burst
cover: read_slang -D COVER cm_wr_burst.v cm_formal_burst.sv --top cm_formal_burst
prep -top cm_formal_burst
flatten
opt_clean

[files]
../rtl/wr/cm_wr_burst.v
cm_formal_burst.sv
