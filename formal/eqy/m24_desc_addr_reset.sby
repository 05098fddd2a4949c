[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -I . cm_ctl_desc.v cm_ctl_desc_mutant.v cm_miter_desc.sv --top cm_miter_desc
prep -top cm_miter_desc
flatten
memory_map
setundef -init -zero
opt_clean

[files]
@GOLD@/rtl/include/cm_defs.vh
@GOLD@/rtl/include/cm_tab.vh
@GOLD@/rtl/include/cm_ctl.vh
@GOLD@/rtl/ctl/cm_ctl_desc.v
@GOLD@/formal/eqy/cm_miter_desc.sv
cm_ctl_desc_mutant.v @MUTANT@
