GATE_SYNTH_RUN ?= gatesyn $(GATE_SOURCE)/tools/gates_synth.tcl
GATE_SIM ?= poppy sim
GATE_SIM_FLAGS ?= --timescale 1ns/1ps -nospecify
GATE_EQUIV_RUN ?= $(GATE_SOURCE)/tools/gates_equiv.sh
