# Line and branch coverage of the RTL with Verilator, at the small size.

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
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-IMPLICIT --top-module tb_top $(COV_PARAMS) \
  -j $(COV_BUILD_JOBS) -MAKEFLAGS "OPT_FAST=$(COV_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(COV_OPT)"

.PHONY: coverage coverage-build coverage-run

coverage: coverage-run
	python3 cov/report.py $(COV_DIR)/runs/merged.info --points $(COV_DIR)/runs/merged.dat \
	  --threshold $(COV_THRESHOLD)

coverage-build: $(COV_BIN)

# The control file must come before the sources it applies to.
$(COV_BIN): $(COV_SOURCES) cov/report.py
	@mkdir -p $(COV_DIR)
	rm -rf $(COV_DIR)/obj
	python3 cov/report.py --write-control $(COV_CONTROL)
	CM_ROOT=$(CURDIR) verilator $(COV_VFLAGS) $(COV_CONTROL) -f dv/tb/tb.f cov/cm_cover.sv \
	  --Mdir $(COV_DIR)/obj -o tb_top > $(COV_DIR)/build.log 2>&1 || (tail -40 $(COV_DIR)/build.log; exit 1)

coverage-run: $(COV_BIN)
	python3 cov/run.py --binary $(COV_BIN) --out $(COV_DIR)/runs --params "$(COV_CASE_SIZE)" \
	  --jobs $(COV_JOBS)
