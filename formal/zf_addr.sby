[tasks]
prove
steps
steps_cover

[options]
timeout 900
prove: mode prove
prove: depth 1
steps: mode prove
steps: depth 1
steps_cover: mode cover
steps_cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_wr_burst.v cm_wr_zf.v cm_formal_zfaddr.sv --top cm_formal_zfaddr
steps: read_slang -I . -D STEPS cm_wr_burst.v cm_wr_zf.v cm_formal_zfaddr.sv --top cm_formal_zfaddr
steps_cover: read_slang -I . -D STEPS -D COVER cm_wr_burst.v cm_wr_zf.v cm_formal_zfaddr.sv --top cm_formal_zfaddr
prep -top cm_formal_zfaddr
flatten
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_wr.vh
../rtl/wr/cm_wr_burst.v
../rtl/wr/cm_wr_zf.v
cm_formal_zfaddr.sv
