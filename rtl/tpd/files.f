cm_tpd.v
