# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= cm_ctl
export DESIGN_NICKNAME = $(DESIGN_NAME)

PNR_RTL ?= $(CM_ROOT)/rtl
export VERILOG_FILES = $(PNR_RTL)/top/cm_top.v \
  $(foreach list,$(wildcard $(PNR_RTL)/*/files.f), \
    $(addprefix $(dir $(list)),$(filter %.v,$(file < $(list)))))
export VERILOG_INCLUDE_DIRS = $(PNR_RTL)/include
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(CM_ROOT)/pnr/cm_unit.sdc

# The twiddle table of cm_tpd is a constant array of 36,864 bits and is built as logic.
# The limit is raised to fit it and no more, so that any other large array is still refused.
export SYNTH_MEMORY_MAX_BITS = 36864

# MACROS
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# Macro pins must sit on routing tracks, which the placer's grid does not ensure.
export POST_MACRO_PLACE_TCL = $(CM_ROOT)/pnr/snap_macros.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# pnr/pnr.mk lowers the utilization of units whose die is sized by their pins.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
# The repairs work on estimated wires, and routing can take up to 10 ps from paths that
# they have closed, so they keep 20 ps in hand, or the block's PNR_SETUP_MARGIN_<module>.
export SETUP_SLACK_MARGIN = $(or $(PNR_SETUP_MARGIN),20)

# Reset recovery and removal are timed from clock tree synthesis on, once placement has
# buffered the reset nets.
export PRE_CTS_TCL = $(CM_ROOT)/pnr/time_resets.tcl

export NUM_CORES ?= 3
