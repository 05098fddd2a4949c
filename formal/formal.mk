FORMAL_DIR := $(CM_ROOT)/formal
FORMAL_BUILD := $(CM_ROOT)/build/formal

# proof name, .sby file and task
FORMAL_PROOFS := \
	comb_commit:comb_commit:prove \
	comb_commit_cover:comb_commit:cover \
	solve_commit:solve_commit:prove \
	solve_columns:solve_commit:columns \
	solve_retire:solve_retire:prove \
	solve_retire_cover:solve_retire:cover \
	solve_frame:solve_retire:frame \
	chol_order:chol_order:prove \
	chol_frame:chol_order:frame \
	ctl_abort:ctl_abort:prove \
	ctl_release:ctl_release:prove \
	ctl_release_cover:ctl_release:cover \
	ctl_deadline:ctl_release:deadline \
	ctl_own:ctl_own:prove \
	ctl_own_cover:ctl_own:cover \
	ctl_order_search:ctl_order:search \
	ctl_order:ctl_order:order \
	ctl_order_cover:ctl_order:cover \
	wr_chunk:wr_chunk:prove \
	wr_chunk_cover:wr_chunk:cover \
	wr_chunk_addr:wr_addr:prove \
	wr_chunk_addr_cover:wr_addr:cover \
	wr_counts:wr_counts:prove \
	wr_counts_cover:wr_counts:cover \
	wr_stage:wr_stage:prove \
	wr_stage_cover:wr_stage:cover \
	wr_tp_addr:wr_tp_addr:prove \
	wr_tp_addr_cover:wr_tp_addr:cover \
	wr_burst:wr_burst:prove \
	wr_burst_cover:wr_burst:cover \
	hbuf_own:hbuf_own:prove \
	hbuf_own_cover:hbuf_own:cover \
	zf_push:zf_wait:push \
	zf_grant:zf_wait:grant \
	zf_share:zf_wait:share \
	rr_share:zf_wait:fair \
	rr_share_cover:zf_wait:fair_cover \
	zf_mark:zf_mark:prove \
	zf_addr:zf_addr:prove \
	rpt_steps:rpt_steps:prove \
	rpt_order:rpt_steps:order \
	sum_grant:sum_grant:prove \
	sum_land:sum_land:prove \
	sum_land_cover:sum_land:cover \
	abort_ack:ctx_abort:ack \
	abort_ack_cover:ctx_abort:ack_cover \
	done_wait:ctx_abort:done \
	done_wait_cover:ctx_abort:done_cover \
	ctx_order:ctx_abort:order \
	b_drain:axi_resp:drain \
	cqe_entry:cq_entry:prove \
	cqe_entry_cover:cq_entry:cover \
	abort_chain:abort_chain:prove \
	abort_chain_cover:abort_chain:cover \
	cp_flight:cp_flight:prove \
	cp_flight_cover:cp_flight:cover \
	zf_steps:zf_addr:steps \
	zf_steps_cover:zf_addr:steps_cover \
	gram_own:gram_own:prove \
	gram_own_cover:gram_own:cover \
	solve_own:solve_own:prove \
	solve_own_cover:solve_own:cover \
	tpd_readout:tpd_rdout:prove \
	tpd_readout_cover:tpd_rdout:cover \
	demap_tp_gap:demap_tp:prove \
	demap_tp_gap_cover:demap_tp:cover \
	wr_tp_drain:wr_tp_drain:prove \
	wr_tp_drain_cover:wr_tp_drain:cover \
	solve_vmap:solve_vmap:prove \
	ctl_kp:ctl_kp:prove \
	ctl_kp_cover:ctl_kp:cover \
	fetch_fallback:fetch_fallback:prove \
	fetch_fallback_cover:fetch_fallback:cover \
	cond_counts:cond_counts:prove \
	cond_counts_cover:cond_counts:cover \
	cond_slots:cond_slots:prove \
	cond_slots_cover:cond_slots:cover \
	cond_rcopy:cond_rcopy:prove \
	cond_restart:cond_rcopy:restart

# Proofs that fail on the current RTL with a counterexample (formal/README.rst). Each must
# end with a counterexample, and any other end, a pass included, fails the summary.
FORMAL_XFAIL :=

FORMAL_NAMES = $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))
formal_field = $(word $(2),$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))

.PHONY: formal

# Each proof leaves PASS or FAIL in its status file and fails its own target. The proofs
# run with -k, so one failure never stops the others, and the summary fails if any proof
# did not pass.
formal:
	@$(MAKE) --no-print-directory -k $(addprefix formal-run-,$(FORMAL_NAMES)) || true
	@failed=""; \
	for name in $(FORMAL_NAMES); do \
	  case " $(FORMAL_XFAIL) " in \
	  *" $$name "*) \
	    if grep -q 'DONE (FAIL, rc=2)' $(FORMAL_BUILD)/$$name.log 2>/dev/null; then \
	      echo "XFAIL $$name"; \
	    else \
	      failed="$$failed $$name(xpass)"; \
	    fi ;; \
	  *) grep -qx PASS $(FORMAL_BUILD)/$$name.status 2>/dev/null || failed="$$failed $$name" ;; \
	  esac; \
	done; \
	test -z "$$failed" || { echo "formal proofs failed:$$failed"; exit 1; }

formal-run-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/$*.status; \
	if (cd $(FORMAL_DIR) && sby -f -d $(FORMAL_BUILD)/$* $(call formal_field,$*,2).sby \
	    $(call formal_field,$*,3) > $(FORMAL_BUILD)/$*.log 2>&1); then \
	  echo PASS > $(FORMAL_BUILD)/$*.status; echo "PASS  $*"; \
	else \
	  echo FAIL > $(FORMAL_BUILD)/$*.status; echo "FAIL  $*  ($(FORMAL_BUILD)/$*.log)"; \
	  exit 1; \
	fi

# Bounded runs over 5 minutes, kept out of make formal
FORMAL_LONG_PROOFS := \
	solve_columns_long:solve_commit:columns_long

.PHONY: formal-long

formal-long:
	@$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(FORMAL_LONG_PROOFS)"
