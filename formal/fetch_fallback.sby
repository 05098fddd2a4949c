[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -I . cm_fetch_ctx.v cm_formal_fallback.sv --top cm_formal_fallback
cover: read_slang -D COVER -I . cm_fetch_ctx.v cm_formal_fallback.sv --top cm_formal_fallback
prep -top cm_formal_fallback
flatten
opt_clean

[files]
../rtl/include/cm_defs.vh
../rtl/include/cm_fetch.vh
../rtl/fetch/cm_fetch_ctx.v
cm_formal_fallback.sv
