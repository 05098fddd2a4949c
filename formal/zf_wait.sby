[tasks]
push
grant
share
cqe
rpt

[options]
timeout 1800
mode prove
grant: depth 14

[engines]
push: abc pdr
share: abc pdr
cqe: abc pdr
rpt: abc pdr
grant: smtbmc yices

[script]
push: read_slang -I . -D PUSH cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
grant: read_slang -I . -D GRANT cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
share: read_slang -I . -D SHARE cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
cqe: read_slang -I . -D CQE cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
rpt: read_slang -I . -D RPT cm_fifo.v cm_wr_axi.v cm_formal_zfwait.sv --top cm_formal_zfwait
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
