SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
SIM_SEED ?= --seed {seed}
SIM_RANDOM_STATE ?= --two-state=random:{seed} --two-state-module {module}
SYNTH_LINT ?= gatesyn lint --rules chip --no-latches
SYNTH ?= gatesyn
SYNTH_RUN ?= gatesyn $(CM_ROOT)/tools/synth.tcl
