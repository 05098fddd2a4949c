[options]
insbuf off

[gold]
read_slang -I @GOLD@/rtl/include -G LAYERS=4 -G ANTENNAS=8 @GOLD@/rtl/common/cm_rst_stage.v @GOLD@/rtl/common/cm_skid.v @GOLD@/rtl/common/cm_fifo.v @GOLD@/rtl/common/cm_ram_1p.v @GOLD@/rtl/common/cm_ram_2p.v @GOLD@/rtl/comb/cm_comb_wbuf.v @GOLD@/rtl/comb/cm_comb_mac.v @GOLD@/rtl/comb/cm_comb_scale.v @GOLD@/rtl/comb/cm_comb.v --top cm_comb
prep -top cm_comb

[gate]
read_slang -I @GATE@/rtl/include -G LAYERS=4 -G ANTENNAS=8 @GATE@/rtl/common/cm_rst_stage.v @GATE@/rtl/common/cm_skid.v @GATE@/rtl/common/cm_fifo.v @GATE@/rtl/common/cm_ram_1p.v @GATE@/rtl/common/cm_ram_2p.v @GATE@/rtl/comb/cm_comb_wbuf.v @GATE@/rtl/comb/cm_comb_mac.v @GATE@/rtl/comb/cm_comb_scale.v @GATE@/rtl/comb/cm_comb.v --top cm_comb
prep -top cm_comb

# At ex_left == CM_CB_TQ_W the shifted value has its top CM_CB_RHS_W bits equal to a
# nonzero ex_rhs_q, so the else branch saturates too. Only the comparison changes, so
# the unit is proved with matched registers.
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
