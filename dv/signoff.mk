SIGNOFF_LIST ?= dv/signoff.list
SIGNOFF_WORK ?= $(BUILD)/signoff
SIGNOFF_TIMEOUT ?= 7200
SIGNOFF_RUN = python3 dv/run_tests.py --list $(SIGNOFF_LIST) --exact --work $(SIGNOFF_WORK) \
  --sim "$(SIM)" --sim-flags "$(SIM_FLAGS)" --random-state "$(SIM_RANDOM_STATE)" \
  --sim-seed "$(SIM_SEED)" --jobs 1 --timeout $(SIGNOFF_TIMEOUT)

# Accuracy sweeps of the integer model against the double model at 16 layers by 64 antennas
ACCURACY_WORKERS ?= 2
ACCURACY_TRIALS ?= 200
ACCURACY_NEAR ?= 10
ACCURACY_BASES ?= -10 -6 -4 -2 0 1 2 3
ACCURACY_MAX_SLOTS ?= 4
ACCURACY_CHANNELS ?= rayleigh correlated

# The same sweeps with MMSE-IRC, against the double IRC model
IRC_ACCURACY_TRIALS ?= 500
IRC_ACCURACY_BASES ?= 0 4 8 12
IRC_ACCURACY_MAX_SLOTS ?= 8
IRC_BENEFIT_BASES ?= 0 4 8
IRC_BENEFIT_SLOTS ?= 2

.PHONY: ten-slots accuracy accuracy-sinr accuracy-ber accuracy-slot robustness
.PHONY: accuracy-irc accuracy-irc-sinr accuracy-irc-ber accuracy-irc-benefit accuracy-irc-slot

# Ten full-load slots rung at once; a missed deadline aborts its slot and fails the case
ten-slots:
	@status=0; $(SIGNOFF_RUN) top_ten_slots || status=1; \
	python3 dv/measures.py $(SIGNOFF_WORK)/top_ten_slots/run.log cycles bytes_written || status=1; \
	exit $$status

accuracy: accuracy-sinr accuracy-ber accuracy-slot

accuracy-sinr:
	@mkdir -p $(SIGNOFF_WORK)
	@status=0; python3 dv/model/cm_accuracy.py sinr --trials $(ACCURACY_TRIALS) --near $(ACCURACY_NEAR) \
	  --workers $(ACCURACY_WORKERS) > $(SIGNOFF_WORK)/accuracy_sinr.log 2>&1 || status=1; \
	cat $(SIGNOFF_WORK)/accuracy_sinr.log; \
	python3 dv/measures.py $(SIGNOFF_WORK)/accuracy_sinr.log sinr_gap_db sinr_gap_memory_db sinr_channels \
	  sinr_max_condition_db > /dev/null || status=1; \
	exit $$status

accuracy-ber:
	@mkdir -p $(SIGNOFF_WORK)
	@status=0; for channel in $(ACCURACY_CHANNELS); do \
	  log=$(SIGNOFF_WORK)/accuracy_ber_$$channel.log; \
	  python3 dv/model/cm_accuracy.py ber --channel $$channel --bases $(ACCURACY_BASES) \
	    --max-slots $(ACCURACY_MAX_SLOTS) --workers $(ACCURACY_WORKERS) > $$log 2>&1 || status=1; \
	  cat $$log; \
	  python3 dv/measures.py $$log ber_worst_rel_diff_pct ber_bits > /dev/null || status=1; \
	done; exit $$status

# The base 0 dB slot of the BER sweep through the RTL, checked byte for byte
accuracy-slot:
	@status=0; $(SIGNOFF_RUN) top_accuracy_prod || status=1; \
	python3 dv/measures.py $(SIGNOFF_WORK)/top_accuracy_prod/run.log accuracy_sinr_gap_db ber_pi2bpsk ber_qpsk \
	  ber_16qam ber_64qam ber_256qam cycles || status=1; \
	exit $$status

accuracy-irc: accuracy-irc-sinr accuracy-irc-ber accuracy-irc-benefit accuracy-irc-slot

accuracy-irc-sinr:
	@mkdir -p $(SIGNOFF_WORK)
	@status=0; python3 dv/model/cm_irc_accuracy.py sinr --trials $(IRC_ACCURACY_TRIALS) \
	  --workers $(ACCURACY_WORKERS) > $(SIGNOFF_WORK)/accuracy_irc_sinr.log 2>&1 || status=1; \
	cat $(SIGNOFF_WORK)/accuracy_irc_sinr.log; \
	python3 dv/measures.py $(SIGNOFF_WORK)/accuracy_irc_sinr.log irc_sinr_gap_db irc_sinr_gap_applied_db \
	  irc_sinr_trials irc_sinr_max_augmented_condition_db > /dev/null || status=1; \
	exit $$status

accuracy-irc-ber:
	@mkdir -p $(SIGNOFF_WORK)
	@status=0; python3 dv/model/cm_irc_accuracy.py ber --bases $(IRC_ACCURACY_BASES) \
	  --max-slots $(IRC_ACCURACY_MAX_SLOTS) --workers $(ACCURACY_WORKERS) \
	  > $(SIGNOFF_WORK)/accuracy_irc_ber.log 2>&1 || status=1; \
	cat $(SIGNOFF_WORK)/accuracy_irc_ber.log; \
	python3 dv/measures.py $(SIGNOFF_WORK)/accuracy_irc_ber.log irc_ber_worst_rel_diff_pct irc_ber_bits \
	  irc_ber_bursts > /dev/null || status=1; \
	exit $$status

# Double MMSE against double and integer IRC at 8 layers, K_max 8, two interferers 20 dB up
accuracy-irc-benefit:
	@mkdir -p $(SIGNOFF_WORK)
	@status=0; python3 dv/model/cm_irc_accuracy.py benefit --bases $(IRC_BENEFIT_BASES) \
	  --max-slots $(IRC_BENEFIT_SLOTS) --workers $(ACCURACY_WORKERS) \
	  > $(SIGNOFF_WORK)/accuracy_irc_benefit.log 2>&1 || status=1; \
	cat $(SIGNOFF_WORK)/accuracy_irc_benefit.log; \
	grep -q "^MEASURE irc_benefit_" $(SIGNOFF_WORK)/accuracy_irc_benefit.log || \
	  { echo "no benefit figure in $(SIGNOFF_WORK)/accuracy_irc_benefit.log"; status=1; }; \
	exit $$status

# The benefit case on 273 PRBs through the RTL, checked byte for byte
accuracy-irc-slot:
	@status=0; $(SIGNOFF_RUN) top_irc_accuracy_prod || status=1; \
	python3 dv/measures.py $(SIGNOFF_WORK)/top_irc_accuracy_prod/run.log irc_accuracy_sinr_gap_db \
	  irc_accuracy_bursts irc_accuracy_ber_pi2bpsk irc_accuracy_ber_qpsk irc_accuracy_ber_16qam \
	  irc_accuracy_ber_64qam irc_accuracy_ber_256qam cycles || status=1; \
	exit $$status

# The fault scenario at full size through the RTL
robustness:
	@status=0; $(SIGNOFF_RUN) top_fault_prod || status=1; \
	python3 dv/measures.py $(SIGNOFF_WORK)/top_fault_prod/run.log fault_ber_alloc0 fault_ber_alloc1 \
	  fault_ber_alloc2 fault_ber_alloc3 fault_ber_bursts fault_bursts cycles || status=1; \
	exit $$status
