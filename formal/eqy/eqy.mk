EQY_PROOFS := m15_comb_threshold m17_hbuf_zero_clear m20_wbuf_tag_reset m24_desc_addr_reset m19_collect_pair_reset m27_wr_tp_drop_reset m16_tpd_erased_reset
EQY_BUILD := $(CM_ROOT)/build/eqy

.PHONY: eqy

eqy:
	python3 $(CM_ROOT)/formal/eqy/prove.py --work $(EQY_BUILD) $(EQY_PROOFS)
