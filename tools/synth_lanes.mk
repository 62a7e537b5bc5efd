# Synthesis of the line reduction lanes alone with synth.tcl, through the synth target
# of syn/synth.mk, at the lhn36 size

SYNTH_LANES_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
SYNTH_LANES_ROOT    := $(abspath $(dir $(SYNTH_LANES_MK))/..)
SYNTH_LANES_SIZES   ?= lhn36
SYNTH_LANES_THREADS ?= 3
SYNTH_LANES_BUILD   ?= $(SYNTH_LANES_ROOT)/build/syn
SYNTH_LANES_SDC     ?= $(SYNTH_LANES_ROOT)/syn/lhn_lanes.sdc
SYNTH_LANES_SOURCES := rtl/pkg/lhn_pkg.sv rtl/amo/lhn_amo_add.sv \
  rtl/amo/lhn_amo_int.sv rtl/amo/lhn_amo_fminmax.sv rtl/amo/lhn_amo_fadd.sv \
  rtl/amo/lhn_amo_lanes_word.sv rtl/amo/lhn_amo_lanes_fadd.sv rtl/amo/lhn_amo_lanes.sv

.PHONY: synth-lanes

# Each size gets its own file list, with the size's configuration package first
synth-lanes:
	@mkdir -p $(SYNTH_LANES_BUILD)
	@cd $(SYNTH_LANES_ROOT) && for size in $(SYNTH_LANES_SIZES); do \
	  list=$(SYNTH_LANES_BUILD)/lanes_$$size.f; \
	  printf '%s\n' rtl/pkg/$${size}_cfg_pkg.sv $(SYNTH_LANES_SOURCES) > $$list; \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth SYN_NAME=lanes_$$size SYN_TOP=lhn_amo_lanes \
	    SYN_FILE_LIST=$$list SYN_SDC=$(SYNTH_LANES_SDC) SYN_THREADS=$(SYNTH_LANES_THREADS) || exit 1; \
	done
