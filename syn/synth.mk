ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM

SYN_BUILD ?= build/syn
SYN_PARAMS ?= LAYERS=16 ANTENNAS=64 PRBS=273 ALLOCS=24
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= medium
# Units whose latest paths miss at medium effort by a few ps, because medium effort
# spends the spare time of every path on area (syn/README.rst, Results per unit)
SYN_EFFORT_HIGH ?= cm_gram cm_chol
SYN_MEMORY_MAX_BITS ?= 4096

# RVT cells at the SS corner, then the macros that the RAM wrappers can choose
SYN_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
SYN_MACRO_LIBS := $(patsubst %,$(ASAP7_LIB_DIR)/%.lib,$(SYN_MACROS))
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units, each synthesized at full size as a top of its own
SYN_UNITS ?= cm_ctl cm_fetch cm_cond cm_gram cm_chol cm_solve cm_comb cm_tpd cm_demap \
  cm_demap_tp cm_wr

# The whole design in one run, with the units kept and reported by instance
SYN_KEEP ?= $(SYN_UNITS)
SYN_INSTANCES ?= u_ctl u_fetch u_cond u_gram u_chol u_solve u_comb u_tpd u_demap \
  u_demap_tp u_wr

SYN_ENV = SYNTH_FILE_LIST=rtl/cm_top.f \
  SYNTH_SKIP_LISTS=rtl/common/macros/files.f \
  SYNTH_PARAMS="$(SYN_PARAMS)" \
  SYNTH_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" \
  SYNTH_DONT_USE="$(SYN_DONT_USE)" \
  SYNTH_SDC=syn/cm_top.sdc \
  SYNTH_THREADS=$(SYN_THREADS) \
  SYNTH_EFFORT=$(SYN_EFFORT) \
  SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS)

# Slack of the layout estimate, from the closing note of a run
SYN_ESTIMATE = sed -n -e 's/.*FLOW-040.* met with \([0-9.]*\) ps.*/\1/p' \
  -e 's/.*FLOW-040.* missed by \([0-9.]*\) ps.*/-\1/p'

.PHONY: synth synth-libs synth-top synth-budgets

# Port budgets against the borders between laid-out blocks (syn/README.rst, Constraints)
synth-budgets:
	python3 syn/check_budgets.py --table syn/budgets.tsv --sdc syn/cm_top.sdc \
	  --sdc pnr/cm_unit.sdc --files rtl/cm_top.f --top cm_top --units "$(SYN_UNITS)" \
	  $(foreach unit,$(SYN_UNITS),$(if $(strip $(PNR_BLOCKS_$(unit))), \
	    --split "$(unit)=$(strip $(PNR_BLOCKS_$(unit)))"))

synth-libs:
	@for lib in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do \
	  test -f $$lib || { echo "missing library $$lib (is FLOW_HOME set?)"; exit 1; }; \
	done

# One run per unit, then one table
synth: synth-libs
	@mkdir -p $(SYN_BUILD)
	@status=0; \
	for unit in $(SYN_UNITS); do \
	  echo "synthesizing $$unit"; \
	  mkdir -p $(SYN_BUILD)/$$unit; \
	  effort=$(SYN_EFFORT); \
	  case " $(SYN_EFFORT_HIGH) " in *" $$unit "*) effort=high ;; esac; \
	  $(SYN_ENV) SYNTH_EFFORT=$$effort SYNTH_TOP=$$unit SYNTH_OUT=$(SYN_BUILD)/$$unit \
	    $(SYNTH_RUN) > $(SYN_BUILD)/$$unit/synth.log 2>&1 || { \
	    echo "$$unit failed, see $(SYN_BUILD)/$$unit/synth.log"; status=1; }; \
	done; \
	printf "%s\testimate_slack_ps\n" "$$(head -1 $(SYN_BUILD)/$(firstword $(SYN_UNITS))/units.tsv)" \
	  > $(SYN_BUILD)/units.tsv; \
	for unit in $(SYN_UNITS); do \
	  test -f $(SYN_BUILD)/$$unit/units.tsv || continue; \
	  printf "%s\t%s\n" "$$(tail -n +2 $(SYN_BUILD)/$$unit/units.tsv)" "$$($(SYN_ESTIMATE) $(SYN_BUILD)/$$unit/synth.log)" \
	    >> $(SYN_BUILD)/units.tsv; \
	done; \
	column -t $(SYN_BUILD)/units.tsv; \
	exit $$status

synth-top: synth-libs
	@mkdir -p $(SYN_BUILD)/cm_top
	$(SYN_ENV) SYNTH_TOP=cm_top SYNTH_OUT=$(SYN_BUILD)/cm_top SYNTH_KEEP="$(SYN_KEEP)" \
	  SYNTH_UNITS="$(SYN_INSTANCES)" \
	  $(SYNTH_RUN) > $(SYN_BUILD)/cm_top/synth.log 2>&1 || { \
	  tail -20 $(SYN_BUILD)/cm_top/synth.log; exit 1; }
	@echo "whole design, slack by the layout estimate: $$($(SYN_ESTIMATE) $(SYN_BUILD)/cm_top/synth.log) ps"
	@column -t $(SYN_BUILD)/cm_top/units.tsv
