include $(CM_ROOT)/tools/pnr.mk

PNR_BUILD ?= build/pnr
PNR_RTL ?= $(CM_ROOT)/rtl
PNR_THREADS ?= 3

# FLOORPLAN
# Most units have over 11,000 port bits, most of them the 10,704-bit table bus, so their
# die is sized by its edge rather than by its cells. Pins take every second track of M4
# to M7, some 18 a micron of edge, and the rule leaves room for corners and power straps.
PNR_UTILIZATION ?= 40
PNR_EDGE_PER_PIN ?= 0.07
# Largest first, so that a parallel run (make -j) does not end on one long layout
PNR_UNITS ?= cm_solve cm_cond cm_wr cm_demap_tp cm_chol cm_tpd cm_demap cm_fetch cm_comb cm_ctl cm_gram

# UNITS LAID OUT BY MODULE
# A unit with a list PNR_BLOCKS_<unit> is laid out as those modules, each from its own
# PNR_SIZE_<module>, and not as a whole. Every other unit is its own single block.
PNR_BLOCKS = $(or $(strip $(PNR_BLOCKS_$(1))),$(1))
PNR_ALL_BLOCKS = $(foreach unit,$(PNR_UNITS),$(call PNR_BLOCKS,$(unit)))

# SIZES
# The small size is LAYERS=4 ANTENNAS=8 PRBS=6. ALLOCS sizes the tables of cm_ctl, cm_cond,
# cm_comb and cm_demap, which are laid out at 4, the least count that is linted and
# tested. A unit past 40,000 cells at the small size runs at 2 layers, the least even
# count, where it lints there. ANTENNAS is at its minimum of 8 already.
# cm_fetch stays at the small size, because 2 layers take only 72 cells off it.
PNR_SIZE_cm_gram ?= LAYERS=4 ANTENNAS=8
PNR_SIZE_cm_ctl ?= LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=4
PNR_SIZE_cm_comb ?= LAYERS=2 ANTENNAS=8 ALLOCS=4
PNR_SIZE_cm_demap ?= LAYERS=2 ALLOCS=4
# cm_demap_tp has no size parameter, because its eight lanes are the width of the IDFT's
# output, so it is laid out whole at its one size.
PNR_SIZE_cm_demap_tp ?=
PNR_SIZE_cm_chol ?= LAYERS=2
PNR_SIZE_cm_cond ?= LAYERS=2 ANTENNAS=8 ALLOCS=4
PNR_SIZE_cm_solve ?= LAYERS=2 ANTENNAS=8
PNR_SIZE_cm_fetch ?= LAYERS=4 ANTENNAS=8 PRBS=6
# cm_wr is laid out whole at 4 allocations, the least count that is tested, so that its
# modules have no borders of their own.
PNR_SIZE_cm_wr ?= LAYERS=4 ANTENNAS=8 PRBS=6 ALLOCS=4
PNR_SIZE_cm_tpd ?= LAYERS=4 PRBS=6 ALLOCS=24
# cm_tpd is laid out block by block at the small size. Its top is wiring only, and the 13
# lanes are one layout, whose 128 rows are the least a bank is built of.
PNR_BLOCKS_cm_tpd = cm_tpd_lane cm_tpd_in cm_tpd_addr cm_tpd_seq cm_tpd_out
PNR_SIZE_cm_tpd_lane ?= ROWS=128
PNR_SIZE_cm_tpd_in ?= LAYERS=4 ALLOCS=24
PNR_SIZE_cm_tpd_addr ?= PRBS=6
PNR_SIZE_cm_tpd_seq ?= PRBS=6 ALLOCS=24
PNR_SIZE_cm_tpd_out ?=

# SETUP MARGIN
# The repairs see the clock of cm_cond's H~ buffer registers about 80 ps later than
# extraction does, so its paths from gram_hrd_en into u_hbuf, which carry many hold
# buffers, lose up to 95 ps of setup once routed. Its repairs keep 100 ps in hand.
PNR_SETUP_MARGIN_cm_cond ?= 100

# Libraries of the equivalence check, the slow corner's as in synthesis
PNR_PLATFORM = $(FLOW_HOME)/platforms/asap7
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
PNR_CHECK_LIBS = $(sort $(wildcard $(PNR_PLATFORM)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)) \
  $(patsubst %,$(PNR_PLATFORM)/lib/NLDM/%.lib,$(PNR_MACROS))

PNR_WORK = $(CM_ROOT)/$(PNR_BUILD)/$(1)
PNR_RESULTS = $(call PNR_WORK,$(1))/results/asap7/$(1)/base
# The flow runs its own steps one at a time, also under make -j.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CM_ROOT)/pnr/config.mk WORK_HOME=$(call PNR_WORK,$(1)) DESIGN_NAME=$(1) \
  PNR_PARAMS="$(PNR_SIZE_$(1))" PNR_SETUP_MARGIN=$(PNR_SETUP_MARGIN_$(1)) PNR_RTL=$(PNR_RTL) \
  NUM_CORES=$(PNR_THREADS)

.PHONY: pnr pnr-flow pnr-table

pnr-flow:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at the flow scripts"; exit 1; }
	@test -n "$(PNR_ROUTER)" || { echo "the router is not installed"; exit 1; }

# Equivalence of the routed netlist of unit $(1), which leaves the verdict in $$check
PNR_EQUIVALENCE = echo "$(1): equivalence"; \
  rm -rf $$work/eq && mkdir -p $$work/eq/in \
    && cp $$results/6_final.v $$work/eq/in/net.v && cp -r $$work/stages $$work/eq/in/stages \
    && $(call PNR_FLOW,$(1)) $(call PNR_REFERENCE_ARGS,$$work/eq/in/ref.v) \
      > $$work/reference.log 2>&1 || check="no reference"; \
  if [ "$$check" = "not run" ]; then \
    cd $$work/eq && $(call PNR_CHECK_JOB,$(1),$(PNR_CHECK_LIBS)) > job.yaml \
      && $(PNR_CHECK) > $$work/check.log 2>&1; code=$$?; cd $(CM_ROOT); \
    case $$code in 0) check=equal;; 1) check=different;; 2) check=undecided;; \
      *) check="refused ($$code)";; esac; \
  fi

# One unit: each step runs only if the one before it finished, and the row names the
# first step that failed.
pnr-cm_%: pnr-flow
	@unit=cm_$*; work=$(call PNR_WORK,cm_$*); results=$(call PNR_RESULTS,cm_$*); \
	rm -rf $$work; mkdir -p $$work/eq/in; \
	echo "$$unit: synthesis"; \
	$(call PNR_FLOW,cm_$*) $(call PNR_SYNTH_ARGS,$$work) > $$work/synth.log 2>&1 \
	  && cp $(CM_ROOT)/pnr/cm_unit.sdc $$results/1_2_yosys.sdc || failed=synthesis; \
	if [ -z "$$failed" ]; then \
	  pins=$$(awk '/^ *(input|output) / { width = 1; \
	      if ($$2 ~ /^\[/) { gsub(/[^0-9:]/, "", $$2); split($$2, range, ":"); \
	        width = range[1] - range[2] + 1 } \
	      total += width } /^endmodule/ { exit } END { print total }' $$results/1_2_yosys.v); \
	  area=$$(awk '/Chip area for module/ { print $$NF }' $$work/reports/asap7/cm_$*/base/synth_stat.txt); \
	  utilization=$$(awk -v pins=$$pins -v area=$$area 'BEGIN { side = pins * $(PNR_EDGE_PER_PIN) / 4; \
	      u = 100 * area / (side * side); if (u > $(PNR_UTILIZATION)) u = $(PNR_UTILIZATION); \
	      printf "%.1f", u }'); \
	  echo "$$unit: layout, $$pins pins, $$area um2 of cells, $$utilization% utilization"; \
	  $(call PNR_FLOW,cm_$*) $(PNR_LAYOUT_ARGS) CORE_UTILIZATION=$$utilization -o $$results/1_2_yosys.v \
	    -o $$results/1_2_yosys.sdc finish > $$work/layout.log 2>&1 || failed=layout; \
	fi; \
	if [ -z "$$failed" ]; then \
	  $(call PNR_FLOW,cm_$*) $(PNR_LAYOUT_ARGS) RUN_SCRIPT=$(CM_ROOT)/pnr/report.tcl \
	    PNR_REPORT=$$work/layout.tsv PNR_PATHS=$$work/paths.rpt run > $$work/report.log 2>&1 \
	    && test "$$(wc -w < $$work/layout.tsv)" = 8 || failed=report; \
	fi; \
	check="not run"; \
	if [ -z "$$failed" ]; then \
	  $(call PNR_EQUIVALENCE,cm_$*); \
	fi; \
	if [ -n "$$failed" ]; then \
	  echo "$$unit failed at $$failed, see $$work"; \
	  row="- - no - - - - -"; check="not run, $$failed failed"; \
	else \
	  read cells area unrouted drc figures < $$work/layout.tsv; \
	  routed=yes; [ "$$unrouted" = 0 ] || routed="no,$$unrouted"; \
	  row="$$cells $$area $$routed $$drc $$figures"; \
	fi; \
	printf "%s\t%s\t%s\t%s\n" "$$unit" "$(call PNR_ROW_SIZE,cm_$*)" \
	  "$$(echo $$row | tr ' ' '\t')" "$$check" > $$work/row.tsv

# The equivalence check alone, on a unit that has been laid out
pnr-check-cm_%: pnr-flow
	@work=$(call PNR_WORK,cm_$*); results=$(call PNR_RESULTS,cm_$*); check="not run"; \
	test -f $$work/row.tsv -a -f $$results/6_final.v || { echo "cm_$* has no layout"; exit 1; }; \
	$(call PNR_EQUIVALENCE,cm_$*); \
	awk -F '\t' -v OFS='\t' -v check="$$check" '{ $$NF = check; print }' $$work/row.tsv \
	  > $$work/row.new && mv $$work/row.new $$work/row.tsv; \
	echo "cm_$*: $$check"

# Every block, then the table, with one row per block under its unit. A block misses where
# it has no row at its present size, or where a route, a DRC, a slack or the proof fails,
# and make pnr then ends in an error. pnr-table collects the rows of earlier runs.
PNR_ROW_SIZE = $(or $(subst $() ,$(pnr_comma),$(strip $(PNR_SIZE_$(1)))),-)
PNR_TABLE_ROWS = $(foreach unit,$(PNR_UNITS),$(foreach block,$(call PNR_BLOCKS,$(unit)), \
  $(unit):$(block):$(call PNR_ROW_SIZE,$(block))))

define PNR_TABLE
@printf "unit\tmodule\tsize\tcells\tarea_um2\trouted\tdrc\tsetup_wc_ps\thold_wc_ps\tsetup_bc_ps\thold_bc_ps\tequivalence\n" \
  > $(PNR_BUILD)/units.tsv; \
for entry in $(PNR_TABLE_ROWS); do \
  unit=$${entry%%:*}; rest=$${entry#*:}; block=$${rest%%:*}; size=$${rest#*:}; \
  row=$(PNR_BUILD)/$$block/row.tsv; \
  if [ -f $$row ] && [ "$$(cut -f 2 $$row)" = "$$size" ]; then \
    printf "%s\t" $$unit | cat - $$row >> $(PNR_BUILD)/units.tsv; \
  else \
    note="not run"; [ -f $$row ] && note="not run at this size"; \
    printf "%s\t%s\t%s\t-\t-\tno\t-\t-\t-\t-\t-\t%s\n" $$unit $$block "$$size" "$$note" \
      >> $(PNR_BUILD)/units.tsv; \
  fi; \
done; \
column -t -s "$$(printf '\t')" $(PNR_BUILD)/units.tsv; \
awk -F '\t' -v units="$(strip $(PNR_UNITS))" ' \
  function slack(value) { return value ~ /^[0-9]+(\.[0-9]+)?$$/ } \
  NR > 1 { seen[$$1] = 1 } \
  NR > 1 && (NF != 12 || $$6 != "yes" || $$7 != "0" || !slack($$8) || !slack($$9) || \
    !slack($$10) || !slack($$11) || $$12 != "equal") { miss = 1 } \
  END { count = split(units, list, " "); if (count == 0) miss = 1; \
    for (i = 1; i <= count; i++) if (!(list[i] in seen)) { print list[i] ": no row"; miss = 1 } \
    exit miss }' $(PNR_BUILD)/units.tsv \
  || { echo "make pnr: at least one block misses"; exit 1; }
endef

pnr: $(addprefix pnr-,$(PNR_ALL_BLOCKS))
	$(PNR_TABLE)

pnr-table:
	@mkdir -p $(PNR_BUILD)
	$(PNR_TABLE)
