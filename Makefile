export CM_ROOT := $(CURDIR)
include tools/flow.mk
include syn/synth.mk
include syn/gatesim.mk
include pnr/pnr.mk
include formal/formal.mk
include formal/eqy/eqy.mk
include cov/coverage.mk
include dv/signoff.mk

SEED ?= 1
JOBS ?= $(shell nproc)
TOP_F := rtl/cm_top.f
BUILD := build

# Shipped builds: production, the small formal size, the small size with few allocations,
# and the two-layer build of the two-layer tests
SMALL_PARAMS := -GLAYERS=4 -GANTENNAS=8 -GPRBS=6 -GALLOCS=24
FEW_ALLOCS_PARAMS := -GLAYERS=4 -GANTENNAS=8 -GPRBS=6 -GALLOCS=4
TWO_LAYERS_PARAMS := -GLAYERS=2 -GANTENNAS=8 -GPRBS=6 -GALLOCS=4

$(BUILD):
	mkdir -p $(BUILD)

.PHONY: all lint lint-verilator lint-slang lint-format test elab mutants clean

all: lint test elab

lint: lint-verilator lint-slang lint-format synth-budgets

lint-verilator: | $(BUILD)
	verilator --lint-only -Wall -f $(TOP_F) --top-module cm_top
	verilator --lint-only -Wall -f $(TOP_F) --top-module cm_top $(SMALL_PARAMS)
	verilator --lint-only -Wall dv/lint/few_allocs.vlt -f $(TOP_F) --top-module cm_top \
	  $(FEW_ALLOCS_PARAMS)
	verilator --lint-only -Wall dv/lint/few_allocs.vlt -f $(TOP_F) --top-module cm_top \
	  $(TWO_LAYERS_PARAMS)

lint-slang:
	slang -f $(TOP_F) --top cm_top
	slang -f $(TOP_F) --top cm_top $(SMALL_PARAMS)
	slang -f $(TOP_F) --top cm_top $(FEW_ALLOCS_PARAMS)
	slang -f $(TOP_F) --top cm_top $(TWO_LAYERS_PARAMS)

# Every RTL file as Verible formats it with its default options
lint-format: | $(BUILD)
	@status=0; for file in $$(find rtl -name '*.v' | sort); do \
	  verible-verilog-format $$file > $(BUILD)/format.v 2> /dev/null || { echo "$$file: formatter failed"; status=1; continue; }; \
	  cmp -s $(BUILD)/format.v $$file || { echo "$$file: differs from the Verible format"; status=1; }; \
	done; rm -f $(BUILD)/format.v; exit $$status

test:
	python3 dv/run_tests.py --sim "$(SIM)" --sim-flags "$(SIM_FLAGS)" \
	  --random-state "$(SIM_RANDOM_STATE)" --sim-seed "$(SIM_SEED)" --jobs $(JOBS) $(TESTS)

# Each build must elaborate with no index that can pass the end of its array. A run that
# leaves no record of a clean end, or a record without warning counts, fails too.
ELAB_CHECK = python3 -c 'import json, sys; \
  record = json.load(open(sys.argv[1])); \
  counts = record["counts"]["warnings_by_code"]; \
  found = {code: counts[code] for code in sys.argv[2:] if counts.get(code, 0)}; \
  print("%s: %s, index warnings %s" % (sys.argv[1], record["end"], found or "none")); \
  sys.exit(not (record["end"] == "pass" and record["exit_code"] == 0 and not found))'

define ELAB_RUN
rm -f $(BUILD)/elab_$(1).json; \
$(call SYNTH_LINT,$(BUILD)/elab_$(1).json) --top cm_top -f $(TOP_F) $(2) || status=1; \
$(ELAB_CHECK) $(BUILD)/elab_$(1).json $(SYNTH_LINT_INDEX_CODES) || status=1
endef

elab: | $(BUILD)
	@status=0; \
	$(call ELAB_RUN,full,); \
	$(call ELAB_RUN,few_allocs,$(FEW_ALLOCS_PARAMS)); \
	exit $$status

# Deliberate one-line faults, each on its own copy of the RTL (dv/mutants/mutants.tsv)
MUTANT_UNITS ?=
mutants:
	python3 dv/mutants/run.py --sim "$(SIM)" --sim-flags "$(SIM_FLAGS)" \
	  --random-state "$(SIM_RANDOM_STATE)" --sim-seed "$(SIM_SEED)" --jobs $(JOBS) \
	  --units "$(MUTANT_UNITS)" $(MUTANTS)

clean:
	rm -rf $(BUILD)
