cm_comb_wbuf.v
cm_comb_mac.v
cm_comb_scale.v
cm_comb.v
