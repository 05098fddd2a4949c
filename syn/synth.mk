ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR ?= $(ASAP7_DIR)/lib/NLDM

SYN_BUILD ?= build/syn
SYN_PARAMS ?= LAYERS=16 ANTENNAS=64 PRBS=273 ALLOCS=24
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= medium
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

# Units that keep their border, and their instances in cm_top
SYN_KEEP ?= cm_ctl cm_fetch cm_cond cm_gram cm_chol cm_solve cm_comb cm_tpd cm_demap \
  cm_demap_tp cm_wr
SYN_UNITS ?= u_ctl u_fetch u_cond u_gram u_chol u_solve u_comb u_tpd u_demap u_demap_tp u_wr

.PHONY: synth
synth:
	@for lib in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do \
	  test -f $$lib || { echo "missing library $$lib (is FLOW_HOME set?)"; exit 1; }; \
	done
	@mkdir -p $(SYN_BUILD)
	SYNTH_TOP=cm_top \
	SYNTH_FILE_LIST=rtl/cm_top.f \
	SYNTH_SKIP_LISTS=rtl/common/macros/files.f \
	SYNTH_PARAMS="$(SYN_PARAMS)" \
	SYNTH_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" \
	SYNTH_DONT_USE="$(SYN_DONT_USE)" \
	SYNTH_SDC=syn/cm_top.sdc \
	SYNTH_KEEP="$(SYN_KEEP)" \
	SYNTH_UNITS="$(SYN_UNITS)" \
	SYNTH_OUT=$(SYN_BUILD) \
	SYNTH_THREADS=$(SYN_THREADS) \
	SYNTH_EFFORT=$(SYN_EFFORT) \
	SYNTH_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
	$(SYNTH_RUN) > $(SYN_BUILD)/synth.log 2>&1 || { tail -40 $(SYN_BUILD)/synth.log; exit 1; }
	@grep -A12 "=== RESULTS" $(SYN_BUILD)/synth.log
	@column -t $(SYN_BUILD)/units.tsv
