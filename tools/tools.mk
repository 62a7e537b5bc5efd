# Tool bindings. Everything outside tools/ refers to these variables only.

SIM          ?= poppy sim --stop-after-errors 100
SIM_FAULT    ?= poppy sim
SIM_VERILATE ?= poppy verilate
VERILATOR    ?= verilator
SLANG        ?= slang
SYNTH        ?= gatesyn
SYNTH_LINT   ?= gatesyn lint --rules chip --no-latches
PNR          ?= laypnr
EQCHECK      ?= eqcheck
RUMUR        ?= rumur

TOOLS_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Synthesis script, with the words TOP FILE_LIST SDC OUT_DIR THREADS
SYNTH_SCRIPT ?= $(SYNTH) $(TOOLS_DIR)/synth.tcl
