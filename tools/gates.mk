# As in SYNTH_RUN, the run record ends a run whose constraint file has a failed command
# with a nonzero code. It goes into the run's SYNTH_OUT.
GATE_SYNTH_RUN ?= sh -c 'exec gatesyn --run-record "$$SYNTH_OUT/synth.run.json" \
  $(GATE_SOURCE)/tools/gates_synth.tcl'
GATE_SIM ?= poppy sim
GATE_SIM_FLAGS ?= --timescale 1ns/1ps -nospecify
GATE_EQUIV_RUN ?= $(GATE_SOURCE)/tools/gates_equiv.sh
