COV_DIR ?= build/cov
COV_JOBS ?= 2
COV_BUILD_JOBS ?= $(shell nproc)
COV_OPT ?= -O1
COV_THRESHOLD ?= 90
COV_PARAMS := -GLAYERS=4 -GANTENNAS=8 -GPRBS=6 -GALLOCS=24
COV_CASE_SIZE := 4 8 6 24
COV_BIN := $(COV_DIR)/obj/tb_top
COV_CONTROL := $(COV_DIR)/exclusions.vlt
COV_SOURCES := $(wildcard rtl/cm_top.f rtl/*/files.f rtl/*/*.v rtl/include/*.vh rtl/common/macros/* \
  dv/tb/tb.f dv/tb/*.sv dv/tb/*.svh dv/sva/*.sv) cov/cm_cover.sv cov/coverage.mk cov/exclusions

# The model is compiled in one group per build job. Fast code is compiled at -O1 and the
# one-time setup code (coverage point tables) at -O0, because the build, not the runs,
# takes most of the target's time.
COV_VFLAGS := --binary --coverage-line --coverage-user --assert --timing \
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-IMPLICIT --top-module tb_top \
  -j $(COV_BUILD_JOBS) -MAKEFLAGS "OPT_FAST=$(COV_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COV_OPT)"

# A second build at 69 PRBs runs the cases that the coverage size cannot hold (the
# transform-precoding size and store capacity rules). Its hits are added to the points of
# the coverage build that have the same file, line and instance, and nothing else of it
# is counted.
COV_WIDE_PARAMS := -GLAYERS=4 -GANTENNAS=8 -GPRBS=69 -GALLOCS=24
COV_WIDE_CASE_SIZE := 4 8 69 24
COV_WIDE_BIN := $(COV_DIR)/obj_wide/tb_top

.PHONY: coverage coverage-build coverage-run

coverage: coverage-run
	python3 cov/report.py $(COV_DIR)/runs/merged.info --points $(COV_DIR)/runs/merged.dat \
	  --threshold $(COV_THRESHOLD)

coverage-build: $(COV_BIN) $(COV_WIDE_BIN)

# The control file must come before the sources it applies to.
$(COV_BIN): $(COV_SOURCES) cov/report.py
	@mkdir -p $(COV_DIR)
	rm -rf $(COV_DIR)/obj
	python3 cov/report.py --write-control $(COV_CONTROL)
	CM_ROOT=$(CURDIR) verilator $(COV_VFLAGS) $(COV_PARAMS) $(COV_CONTROL) -f dv/tb/tb.f cov/cm_cover.sv \
	  --Mdir $(COV_DIR)/obj -o tb_top > $(COV_DIR)/build.log 2>&1 || (tail -40 $(COV_DIR)/build.log; exit 1)

$(COV_WIDE_BIN): $(COV_SOURCES) cov/report.py
	@mkdir -p $(COV_DIR)
	rm -rf $(COV_DIR)/obj_wide
	python3 cov/report.py --write-control $(COV_CONTROL)
	CM_ROOT=$(CURDIR) verilator $(COV_VFLAGS) $(COV_WIDE_PARAMS) $(COV_CONTROL) -f dv/tb/tb.f cov/cm_cover.sv \
	  --Mdir $(COV_DIR)/obj_wide -o tb_top > $(COV_DIR)/build_wide.log 2>&1 || (tail -40 $(COV_DIR)/build_wide.log; exit 1)

coverage-run: $(COV_BIN) $(COV_WIDE_BIN)
	python3 cov/run.py --binary $(COV_WIDE_BIN) --out $(COV_DIR)/runs_wide --params "$(COV_WIDE_CASE_SIZE)" \
	  --jobs $(COV_JOBS)
	python3 cov/run.py --binary $(COV_BIN) --out $(COV_DIR)/runs --params "$(COV_CASE_SIZE)" \
	  --jobs $(COV_JOBS) --add $(COV_DIR)/runs_wide/merged.dat

# Deprecoder states of the deprecoder cases, to place their deadlines again when its
# timing changes (cov/make_cases.py)
TIMING_DIR := $(COV_DIR)/timing
TIMING_CASES := tpd_timing tpd_abort tpd_head_abort
TIMING_SIM = $(SIM) $(SIM_FLAGS) -f dv/tb/tb.f cov/tpd_timing.sv --top tb_top $(COV_PARAMS) \
  $(subst {module},cm_top,$(subst {seed},1,$(SIM_RANDOM_STATE))) $(subst {seed},1,$(SIM_SEED))

.PHONY: tpd-timing
tpd-timing:
	@mkdir -p $(TIMING_DIR)
	python3 cov/make_cases.py tpd_timing --out $(TIMING_DIR)
	@for name in $(TIMING_CASES); do \
	  case=$(TIMING_DIR)/cov_$$name.txt; [ $$name = tpd_timing ] || case=dv/tests/cases/cov_$$name.txt; \
	  CM_ROOT=$(CURDIR) $(TIMING_SIM) +case=$(CURDIR)/$$case > $(TIMING_DIR)/$$name.log 2>&1; \
	  grep -q '^TPD ' $(TIMING_DIR)/$$name.log || { echo "$$name: no monitor output"; exit 1; }; \
	  echo "$$name:"; python3 cov/make_cases.py $$name --timing $(TIMING_DIR)/$$name.log || exit 1; \
	done
