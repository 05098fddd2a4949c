[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -D RDOUT_GAP=5 -I . cm_rst_stage.v cm_tpd_plan_rom.v cm_recip.v cm_tpd_scal.v cm_tpd_twiddle_rom.v cm_tpd_twiddle.v cm_tpd_legs.v cm_tpd_pass.v cm_tpd_rdout.v cm_tpd_seq.v cm_fifo.v cm_tpd_out.v cm_formal_rdout.sv --top cm_formal_rdout
cover: read_slang -D RDOUT_GAP=5 -D COVER -I . cm_rst_stage.v cm_tpd_plan_rom.v cm_recip.v cm_tpd_scal.v cm_tpd_twiddle_rom.v cm_tpd_twiddle.v cm_tpd_legs.v cm_tpd_pass.v cm_tpd_rdout.v cm_tpd_seq.v cm_fifo.v cm_tpd_out.v cm_formal_rdout.sv --top cm_formal_rdout
prep -top cm_formal_rdout
cutpoint w:u_seq.scal_busy w:u_seq.scal_valid w:u_seq.scal_upd w:u_seq.pass_end w:u_seq.tokens_idle w:u_seq.iss_valid
flatten
memory_map
opt -fast
setundef -anyseq
opt_clean

[files]
../rtl/common/cm_rst_stage.v
../rtl/include/cm_defs.vh
../rtl/include/cm_tab.vh
../rtl/include/cm_tpd.vh
../rtl/include/cm_seed_tab.vh
../rtl/common/cm_fifo.v
../rtl/tpd/cm_tpd_plan_rom.v
../rtl/common/cm_recip.v
../rtl/tpd/cm_tpd_scal.v
../rtl/tpd/cm_tpd_twiddle_rom.v
../rtl/tpd/cm_tpd_twiddle.v
../rtl/tpd/cm_tpd_legs.v
../rtl/tpd/cm_tpd_pass.v
../rtl/tpd/cm_tpd_rdout.v
../rtl/tpd/cm_tpd_seq.v
../rtl/tpd/cm_tpd_out.v
cm_formal_rdout.sv
