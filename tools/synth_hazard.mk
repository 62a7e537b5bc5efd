# Synthesis of the line hazard unit alone with synth.tcl, through the synth target of
# syn/synth.mk, at the lhn36 size

SYNTH_HAZARD_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
SYNTH_HAZARD_ROOT    := $(abspath $(dir $(SYNTH_HAZARD_MK))/..)
SYNTH_HAZARD_SIZES   ?= lhn36
SYNTH_HAZARD_THREADS ?= 3
SYNTH_HAZARD_BUILD   ?= $(SYNTH_HAZARD_ROOT)/build/syn
SYNTH_HAZARD_SDC     ?= $(SYNTH_HAZARD_ROOT)/syn/lhn_hazard.sdc
SYNTH_HAZARD_SOURCES := rtl/pkg/lhn_pkg.sv rtl/common/lhn_ffs.sv rtl/hazard/lhn_hazard.sv

.PHONY: synth-hazard

# Each size gets its own file list, with the size's configuration package first
synth-hazard:
	@mkdir -p $(SYNTH_HAZARD_BUILD)
	@cd $(SYNTH_HAZARD_ROOT) && for size in $(SYNTH_HAZARD_SIZES); do \
	  list=$(SYNTH_HAZARD_BUILD)/hazard_$$size.f; \
	  printf '%s\n' rtl/pkg/$${size}_cfg_pkg.sv $(SYNTH_HAZARD_SOURCES) > $$list; \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth SYN_NAME=hazard_$$size SYN_TOP=lhn_hazard \
	    SYN_FILE_LIST=$$list SYN_SDC=$(SYNTH_HAZARD_SDC) SYN_THREADS=$(SYNTH_HAZARD_THREADS) || exit 1; \
	done
