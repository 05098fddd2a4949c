# A command line that names this file beside the top Makefile reads it twice, so the
# second reading is skipped.
ifndef GATE_MK_READ
GATE_MK_READ := 1
include $(CM_ROOT)/tools/gates.mk

GATE_BUILD ?= build/gates
GATE_PARAMS ?= LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=24
GATE_THREADS ?= 3
GATE_EQUIV_WALL_S ?= 3600
GATE_EQUIV_RSS_GB ?= 8
GATE_JOBS ?= 1

# Proofs of units and modules start from every power-up state unless a reset is named
# (NAME=VALUE pairs, held for two cycles). A kept netlist is proved again without a new
# synthesis when GATE_EQUIV_RESYNTH is no and its synthesis inputs match the snapshot.
GATE_EQUIV_RESET ?=
GATE_EQUIV_RESYNTH ?= yes
gate_comma := ,

# Every step reads the sources from a snapshot of the last commit, taken by
# gatesim-source (which gatesim-synth runs first), so that the netlist, the testbench
# and the reference agree while the working tree moves on.
GATE_SOURCE := $(abspath $(GATE_BUILD))/source
GATE_NETLIST := $(abspath $(GATE_BUILD))/syn/cm_top.v
GATE_STAGES := $(abspath $(GATE_BUILD))/syn/stages
GATE_SIM_NETLIST := $(abspath $(GATE_BUILD))/sim/cm_top_netlist.v

# Functional cell models of the platform. They exist for the TT corner only, and the
# run has no timing, so they serve for the SS netlist.
ASAP7_VERILOG_DIR ?= $(ASAP7_DIR)/verilog/stdcell
GATE_CELL_MODELS := $(addprefix $(ASAP7_VERILOG_DIR)/asap7sc7p5t_, \
  AO_RVT_TT_201020.v \
  INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v \
  SEQ_RVT_TT_220101.v \
  SIMPLE_RVT_TT_201020.v)

GATE_RUN_TESTS = GATE_NETLIST=$(GATE_SIM_NETLIST) python3 $(GATE_SOURCE)/dv/run_tests.py \
  --list $(GATE_SOURCE)/dv/gate/tests.list --sim "$(GATE_SIM)" \
  --sim-flags "$(GATE_SIM_FLAGS) $(addprefix -v ,$(GATE_CELL_MODELS))" \
  --sim-seed "$(SIM_SEED)" --jobs $(GATE_JOBS) --work $(abspath $(GATE_BUILD))/tests --exact

# Summary line of the known-value checker in a run log; a log without one fails
GATE_XCHECK = awk '/^XCHECK [0-9]+ edges checked/ { found = 1; checked = $$2; unknown = $$5 } \
  END { if (!found) { print "no known-value summary in " FILENAME; exit 1 } \
        printf "%d edges after reset checked, %d with an unknown control output\n", checked, unknown; \
        exit !(checked > 0 && unknown == 0) }'

.PHONY: gatesim gatesim-source gatesim-synth gatesim-test gatesim-xcheck gatesim-equiv \
  gatesim-snapshot-check gatesim-source-check gatesim-models-check gatesim-equiv-units \
  gatesim-equiv-modules gatesim-equiv-table gatesim-dsec-units

# Every step runs, and the target fails if any of them fails
gatesim:
	@status=0; \
	for step in gatesim-synth gatesim-test gatesim-xcheck gatesim-equiv; do \
	  $(MAKE) --no-print-directory $$step || { \
	    echo "FAIL $$step"; status=1; }; \
	done; \
	exit $$status

# SNAPSHOT
gatesim-source:
	@rm -rf $(GATE_SOURCE)
	@mkdir -p $(GATE_SOURCE)
	git archive HEAD rtl dv syn tools | tar -x -C $(GATE_SOURCE)
	@git rev-parse HEAD > $(GATE_SOURCE)/commit

gatesim-snapshot-check:
	@test -f $(GATE_SOURCE)/commit || { echo "no source snapshot, run gatesim-source"; exit 1; }

# SYNTHESIS
# The memory limit stays raised as in the runs recorded so far, although no array of
# the current RTL at the small size exceeds the default.
gatesim-synth: SYN_PARAMS = $(GATE_PARAMS)
gatesim-synth: SYN_THREADS = $(GATE_THREADS)
gatesim-synth: SYN_MEMORY_MAX_BITS = 100000000

gatesim-synth: synth-libs gatesim-source
	@rm -rf $(GATE_BUILD)/syn $(GATE_BUILD)/sim
	@mkdir -p $(GATE_BUILD)/syn
	cd $(GATE_SOURCE) && $(SYN_ENV) CM_ROOT=$(GATE_SOURCE) SYNTH_TOP=cm_top \
	  SYNTH_OUT=$(dir $(GATE_NETLIST)) SYNTH_STAGES=$(GATE_STAGES) \
	  SYNTH_KEEP="$(SYN_KEEP)" SYNTH_UNITS="$(SYN_INSTANCES)" \
	  $(GATE_SYNTH_RUN) > $(dir $(GATE_NETLIST))synth.log 2>&1 || { \
	  tail -20 $(dir $(GATE_NETLIST))synth.log; exit 1; }
	@cp $(GATE_SOURCE)/commit $(GATE_BUILD)/syn/commit
	@echo "commit $$(cat $(GATE_SOURCE)/commit), slack by the layout estimate:" \
	  "$$($(SYN_ESTIMATE) $(GATE_BUILD)/syn/synth.log) ps"
	@column -t $(GATE_BUILD)/syn/units.tsv

# A later snapshot may drive the checks of a netlist only where the RTL, the constraints
# and the synthesis script are the same in both commits. The make files and the wrapper
# script are left out, so a change to the gate-level settings needs a new netlist.
GATE_SYNTH_INPUTS := rtl syn/cm_top.sdc syn/budgets.sdc syn/budgets.tsv tools/synth.tcl

gatesim-source-check: gatesim-snapshot-check
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST)"; exit 1; }
	@test -f $(GATE_BUILD)/syn/commit || { echo "no commit recorded beside the netlist"; exit 1; }
	@netlist=$$(cat $(GATE_BUILD)/syn/commit); source=$$(cat $(GATE_SOURCE)/commit); \
	git diff --quiet $$netlist $$source -- $(GATE_SYNTH_INPUTS) || { \
	  echo "the netlist of $$netlist and the snapshot of $$source differ in synthesis inputs"; \
	  exit 1; }; \
	echo "netlist of commit $$netlist, checks from commit $$source"

# SIMULATION
# The testbench instantiates cm_top with parameters, so the netlist's top is renamed
# and cm_top comes from the parameterized wrapper in dv/gate.
$(GATE_SIM_NETLIST): $(GATE_NETLIST)
	@mkdir -p $(dir $@)
	sed -e 's/^module cm_top\b/module cm_top_netlist/' $< > $@
	@grep -q '^module cm_top_netlist\b' $@ || { echo "no module cm_top in $<"; exit 1; }

gatesim-models-check:
	@for file in $(GATE_CELL_MODELS); do \
	  test -f $$file || { echo "missing cell model $$file (is FLOW_HOME set?)"; exit 1; }; \
	done

gatesim-test gatesim-xcheck: gatesim-source-check gatesim-models-check $(GATE_SIM_NETLIST)

# Top-level cases on the netlist. Each must pass and keep every control output known.
GATE_TESTS ?= top_qpsk_one_gates top_abort_exact_gates top_tp_read_error_gates \
  top_soft_reset_mid_gates top_rd_errors_gates top_exact_resets_gates \
  top_reset_zero_fill_gates

gatesim-test:
	@status=0; \
	$(GATE_RUN_TESTS) $(GATE_TESTS) || status=1; \
	for test in $(GATE_TESTS); do \
	  result=$$($(GATE_XCHECK) $(GATE_BUILD)/tests/$$test/run.log) || status=1; \
	  echo "$$test: $$result"; \
	done; \
	exit $$status

# The verdict rests on the checker alone; each test's own result is printed above it.
# Both cases leave reset three times: from the unknown power-up state, then after
# register writes, or with reads and writes in flight.
GATE_XCHECK_TESTS := top_hard_reset_regs_gates top_hard_reset_mid_gates

gatesim-xcheck:
	-$(GATE_RUN_TESTS) $(GATE_XCHECK_TESTS)
	@status=0; \
	for test in $(GATE_XCHECK_TESTS); do \
	  result=$$($(GATE_XCHECK) $(GATE_BUILD)/tests/$$test/run.log) || status=1; \
	  echo "$$test: $$result"; \
	done; \
	exit $$status

# EQUIVALENCE
gatesim-equiv: gatesim-source-check synth-libs
	@test -d $(GATE_STAGES) || { echo "no stages in $(GATE_STAGES)"; exit 1; }
	CM_ROOT=$(GATE_SOURCE) EQUIV_FILE_LIST=$(GATE_SOURCE)/rtl/cm_top.f \
	  EQUIV_PARAMS="$(GATE_PARAMS)" EQUIV_BOXES="$(SYN_MACROS)" \
	  EQUIV_LIBS="$(SYN_CELL_LIBS)" \
	  EQUIV_THREADS=$(GATE_THREADS) EQUIV_WALL_S=$(GATE_EQUIV_WALL_S) \
	  EQUIV_RSS_GB=$(GATE_EQUIV_RSS_GB) \
	  $(GATE_EQUIV_RUN) $(GATE_BUILD)/equiv cm_top $(GATE_NETLIST) $(GATE_STAGES) || { \
	  status=$$?; tail -20 $(GATE_BUILD)/equiv/equiv.log 2>/dev/null \
	    || tail -20 $(GATE_BUILD)/equiv/ref.log; \
	  echo "equivalence of cm_top: exit $$status, not proved"; exit 1; }
	@echo "equivalence of cm_top: proved"

# Each unit synthesized alone at the small size from the same snapshot, then proved.
# This proves netlists of the units, not the netlist of cm_top: the kept units of that
# netlist have lost their unused and constant port bits and no longer match the RTL.
GATE_EQUIV_UNITS ?= cm_gram cm_fetch cm_comb cm_ctl cm_demap cm_cond cm_demap_tp cm_chol \
  cm_solve cm_tpd cm_wr

# Modules of a unit whose whole proof gives no answer, each synthesized as a top of its
# own and proved. An entry is unit/module, followed by :NAME=VALUE for each parameter
# that the unit gives the instance beyond the sizes. An entry unit/unit proves the unit's
# own logic, with the other modules listed for that unit as black boxes.
# GATE_EQUIV_PICK runs only the entries that it names, with the boxes of the whole list.
GATE_EQUIV_MODULES ?=
GATE_EQUIV_PICK ?=

gatesim-equiv-units gatesim-equiv-modules: SYN_PARAMS = $(GATE_PARAMS)
gatesim-equiv-units gatesim-equiv-modules: SYN_THREADS = $(GATE_THREADS)
gatesim-equiv-units gatesim-equiv-modules: SYN_MEMORY_MAX_BITS = 100000000

# Synthesis and proof of the module $top with the parameters $extra and the black boxes
# $boxes into $out, leaving one verdict line named $label with the proof's limits, time
# and memory. The sizes go to the module where it declares them.
define GATE_PROVE
verdict=proved; \
if [ "$(GATE_EQUIV_RESYNTH)" = no ] && [ -f $$out/$$top.v ] && [ -f $$out/commit ] \
  && git diff --quiet $$(cat $$out/commit) $$(cat $(GATE_SOURCE)/commit) -- $(GATE_SYNTH_INPUTS); then \
  echo "$$label: netlist of commit $$(cat $$out/commit) kept"; \
else \
  rm -rf $$out; mkdir -p $$out; \
  (cd $(GATE_SOURCE) && $(SYN_ENV) SYNTH_PARAMS="$(GATE_PARAMS) $$extra" SYNTH_BOXES="$$boxes" \
    CM_ROOT=$(GATE_SOURCE) SYNTH_TOP=$$top SYNTH_OUT=$$out SYNTH_STAGES=$$out/stages \
    $(GATE_SYNTH_RUN)) > $$out/synth.log 2>&1 && cp $(GATE_SOURCE)/commit $$out/commit \
    || verdict="synthesis failed"; \
fi; \
if [ "$$verdict" = proved ]; then \
  CM_ROOT=$(GATE_SOURCE) EQUIV_FILE_LIST=$(GATE_SOURCE)/rtl/cm_top.f \
    EQUIV_PARAMS="$$(for p in $(GATE_PARAMS) $$extra; do \
      grep -q "parameter integer $${p%%=*}\b" $$(grep -l "^module $$top\b" -r $(GATE_SOURCE)/rtl) \
      && echo $$p; done)" \
    EQUIV_BOXES="$(SYN_MACROS)" EQUIV_MODULE_BOXES="$$boxes" EQUIV_LIBS="$(SYN_CELL_LIBS)" \
    EQUIV_THREADS=$(GATE_THREADS) EQUIV_WALL_S=$(GATE_EQUIV_WALL_S) \
    EQUIV_RSS_GB=$(GATE_EQUIV_RSS_GB) EQUIV_RESET="$(GATE_EQUIV_RESET)" \
    $(GATE_EQUIV_RUN) $$out/equiv $$top $$out/$$top.v $$out/stages \
    || verdict="not proved, exit $$?"; \
fi; \
cells=$$(tail -n +2 $$out/units.tsv 2>/dev/null | cut -f2); \
used=$$(cat $$out/equiv/used.txt 2>/dev/null); \
printf "%s\t%s\t%s\t%s\t%s\n" $$label "$${cells:-none}" "$$verdict" \
  "$(GATE_EQUIV_WALL_S) s, $(GATE_EQUIV_RSS_GB) GB$(if $(GATE_EQUIV_RESET),$(gate_comma) reset $(GATE_EQUIV_RESET))" \
  "$${used:-not run}" > $$out/verdict.tsv; \
echo "$$label: $$verdict"; \
[ "$$verdict" = proved ] || status=1
endef

gatesim-equiv-units: gatesim-snapshot-check synth-libs
	@status=0; \
	for unit in $(GATE_EQUIV_UNITS); do \
	  top=$$unit; extra=; boxes=; label=$$unit; out=$(abspath $(GATE_BUILD))/units/$$unit; \
	  $(GATE_PROVE); \
	done; \
	$(MAKE) --no-print-directory gatesim-equiv-table GATE_EQUIV_UNITS="$(GATE_EQUIV_UNITS)" \
	  GATE_EQUIV_MODULES=; \
	exit $$status

gatesim-equiv-modules: gatesim-snapshot-check synth-libs
	@status=0; \
	for entry in $(or $(GATE_EQUIV_PICK),$(GATE_EQUIV_MODULES)); do \
	  spec=$${entry%%:*}; unit=$${spec%%/*}; top=$${spec#*/}; \
	  extra=$$(echo "$$entry:" | cut -d: -f2- | tr : ' '); label=$$entry; boxes=; \
	  if [ "$$top" = "$$unit" ]; then \
	    boxes=$$(for other in $(GATE_EQUIV_MODULES); do other=$${other%%:*}; \
	      [ "$${other%%/*}" = "$$unit" ] && [ "$${other#*/}" != "$$unit" ] && echo $${other#*/}; \
	      done | sort -u); \
	  fi; \
	  out=$(abspath $(GATE_BUILD))/modules/$$unit/$$(echo "$$entry" | cut -d/ -f2 | tr := _); \
	  $(GATE_PROVE); \
	done; \
	$(MAKE) --no-print-directory gatesim-equiv-table GATE_EQUIV_UNITS= \
	  GATE_EQUIV_MODULES="$(GATE_EQUIV_MODULES)"; \
	exit $$status

# Where the checker gives no answer, Yosys and ABC prove the netlist that
# gatesim-equiv-units kept for the unit, against the RTL of the same snapshot, with the
# macros compared at their pins. Both designs start with every register at 0 and hold
# the unit's reset port (rst_in_n, or rst_n on cm_tpd) low for two cycles, and
# the claim starts after that. An output bit counts only where the RTL gives it a known
# value (syn/gatesim.rst).
GATE_DSEC_UNITS ?= cm_demap cm_demap_tp cm_solve cm_wr cm_tpd
GATE_DSEC_WALL_S ?= 1800
GATE_DSEC_RSS_GB ?= 6

gatesim-dsec-units: gatesim-snapshot-check synth-libs
	@status=0; \
	for unit in $(GATE_DSEC_UNITS); do \
	  out=$(abspath $(GATE_BUILD))/units/$$unit; \
	  if [ -f $$out/$$unit.v ] && [ -f $$out/commit ] \
	    && git diff --quiet $$(cat $$out/commit) $$(cat $(GATE_SOURCE)/commit) -- $(GATE_SYNTH_INPUTS); then \
	    verdict=proved; \
	    CM_ROOT=$(GATE_SOURCE) DSEC_FILE_LIST=$(GATE_SOURCE)/rtl/cm_top.f \
	      DSEC_PARAMS="$$(for p in $(GATE_PARAMS); do \
	        grep -q "parameter integer $${p%%=*}\b" $$(grep -l "^module $$unit\b" -r $(GATE_SOURCE)/rtl) \
	        && echo $$p; done)" \
	      DSEC_BOXES="$(SYN_MACROS)" DSEC_BOX_LIBS="$(SYN_MACRO_LIBS)" \
	      DSEC_CELL_LIBS="$(SYN_CELL_LIBS)" \
	      DSEC_RESET=$$(awk -v unit=$$unit '$$1 == "module" && $$2 ~ "^" unit "( |$$)" { inside = 1 } \
	        inside && /^\);/ { exit } inside' $$(grep -l "^module $$unit\b" -r $(GATE_SOURCE)/rtl) \
	        | grep -qw rst_in_n && echo rst_in_n || echo rst_n) \
	      DSEC_WALL_S=$(GATE_DSEC_WALL_S) DSEC_RSS_GB=$(GATE_DSEC_RSS_GB) \
	      $(GATE_SOURCE)/syn/gate_dsec.sh $$out/dsec $$unit $$out/$$unit.v \
	      || verdict="not proved, exit $$?"; \
	  else \
	    mkdir -p $$out/dsec; verdict="no netlist of this RTL, run gatesim-equiv-units"; \
	  fi; \
	  used=$$(cat $$out/dsec/used.txt 2>/dev/null); \
	  printf "%s\t%s\t%s\t%s\t%s\n" "$$unit (Yosys, ABC)" \
	    "$$(tail -n +2 $$out/units.tsv 2>/dev/null | cut -f2)" "$$verdict" \
	    "$(GATE_DSEC_WALL_S) s, $(GATE_DSEC_RSS_GB) GB" "$${used:-not run}" > $$out/dsec/verdict.tsv; \
	  echo "$$unit: $$verdict ($$(cat $$out/dsec/verdict.txt 2>/dev/null))"; \
	  [ "$$verdict" = proved ] || status=1; \
	done; \
	$(MAKE) --no-print-directory gatesim-equiv-table GATE_EQUIV_MODULES=; \
	exit $$status

# Verdicts run so far, one line each; an entry without one is listed as not run
gatesim-equiv-table:
	@mkdir -p $(GATE_BUILD)/units
	@{ printf "unit or module\tcells\tequivalence\tproof limits\tproof time and memory\n"; \
	  for unit in $(GATE_EQUIV_UNITS); do \
	    cat $(GATE_BUILD)/units/$$unit/verdict.tsv 2>/dev/null \
	      || printf "%s\t-\tnot run\t-\t-\n" $$unit; \
	  done; \
	  for unit in $(GATE_DSEC_UNITS); do \
	    cat $(GATE_BUILD)/units/$$unit/dsec/verdict.tsv 2>/dev/null; \
	  done; \
	  for entry in $(GATE_EQUIV_MODULES); do \
	    spec=$${entry%%:*}; \
	    cat $(GATE_BUILD)/modules/$${spec%%/*}/$$(echo "$$entry" | cut -d/ -f2 | tr := _)/verdict.tsv \
	      2>/dev/null || printf "%s\t-\tnot run\t-\t-\n" $$entry; \
	  done; } > $(GATE_BUILD)/units/equiv.tsv
	@column -t -s "$$(printf '\t')" $(GATE_BUILD)/units/equiv.tsv

endif
