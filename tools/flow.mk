SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
SIM_SEED ?= --seed {seed}
SIM_RANDOM_STATE ?= --two-state=random:{seed} --two-state-module {module}
# Elaboration check, writing a JSON record of the run to $(1): its end, exit code and
# warning counts by code
SYNTH_LINT = gatesyn --run-record $(1) lint --rules chip --no-latches
# Codes of an index that can pass the end of the array that it reads (SV-276), or that is
# wider than the array that it writes (SV-254)
SYNTH_LINT_INDEX_CODES ?= SV-276 SV-254
SYNTH ?= gatesyn
# The run record makes a constraint that fails end the run with a nonzero code, where it
# would otherwise be only a warning. The record goes into the run's SYNTH_OUT.
SYNTH_RUN ?= sh -c 'exec gatesyn --run-record "$$SYNTH_OUT/synth.run.json" $(CM_ROOT)/tools/synth.tcl'
