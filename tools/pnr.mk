PNR_ROUTER ?= $(shell command -v laypnr)
PNR_CHECKER ?= eqcheck
PNR_CHECK_WALL ?= 1800
PNR_CHECK_THREADS ?= 3

# Synthesis of one unit from the flow's variables, with the stages that guide the checker.
# gatesyn lets a constraint file read only below its own folder and DESIGN_HOME, so
# DESIGN_HOME opens the budget table in syn/ to pnr/cm_unit.sdc. The run record turns a
# constraint that fails into a failed step.
PNR_GATESYN_ARGS = YOSYS_EXE=gatesyn DESIGN_HOME=$(CM_ROOT) RUN_RECORD=1
PNR_SYNTH_ARGS = $(PNR_GATESYN_ARGS) RUN_YOSYS_ARGS="--orfs" SYNTH_GATESYN_STAGES=$(1)/stages \
  run-yosys
PNR_REFERENCE_ARGS = $(PNR_GATESYN_ARGS) RUN_YOSYS_ARGS="--orfs -ref $(1)" run-yosys
PNR_LAYOUT_ARGS = OPENROAD_EXE=$(PNR_ROUTER)

# Job of the checker, printed by the shell: $(1) unit, $(2) libraries. The checker runs in
# the unit's eq folder and takes its inputs from eq/in. The reset is named, because the
# RTL defines its state only from reset. An x of the reference (a read past the end of an
# array, which the findings of the reference list) may take any value, as the synthesis
# was free to choose one. A module without rst_n, such as a pipeline of data registers
# alone, is compared with its registers free.
PNR_CHECK_JOB = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst ' ','$(pnr_comma) ',$(patsubst %,'%',$(2)))]" \
  "mode: replace" \
  "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.v.found \
    && echo dont_care || echo free)" \
  "$$(awk '/^module / { print; exit }' in/ref.v | grep -qw rst_n \
    && printf 'reset: {rst_n: 0}\nreset_cycles: 2')" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(PNR_CHECK_WALL)" \
  "threads: $(PNR_CHECK_THREADS)" \
  "report_json: 'report.json'"

pnr_comma := ,

PNR_CHECK = $(PNR_CHECKER) --config job.yaml
