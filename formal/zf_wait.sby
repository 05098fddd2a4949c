[tasks]
push
grant
share
fair
fair_cover

[options]
timeout 1800
~fair_cover: mode prove
grant: depth 14
fair_cover: mode cover
fair_cover: depth 30

[engines]
push: abc pdr
push: abc pdr -y
push: abc pdr -r
share: abc pdr
fair: abc pdr
fair_cover: smtbmc yices
grant: smtbmc yices

[script]
push: read_slang -I . -D PUSH cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
grant: read_slang -I . -D GRANT cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
share: read_slang -I . -D SHARE cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
fair: read_slang -I . -D FAIR cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
fair_cover: read_slang -I . -D FAIR -D COVER cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
prep -top cm_formal_zfwait
push: cutpoint w:u_axi.bt_in_ready
flatten
memory_map
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_wr.vh
../rtl/common/cm_fifo.v
../rtl/wr/cm_wr_axi.v
cm_formal_zfwait.sv
