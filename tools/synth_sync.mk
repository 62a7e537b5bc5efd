# Synthesis of the sync unit alone with synth.tcl, through the synth target of
# syn/synth.mk, at the lhn36 and lhn128 sizes, one size at a time

SYNTH_SYNC_MK      := $(abspath $(lastword $(MAKEFILE_LIST)))
SYNTH_SYNC_ROOT    := $(abspath $(dir $(SYNTH_SYNC_MK))/..)
SYNTH_SYNC_SIZES   ?= lhn36 lhn128
SYNTH_SYNC_THREADS ?= 4
SYNTH_SYNC_BUILD   ?= $(SYNTH_SYNC_ROOT)/build/syn
SYNTH_SYNC_SDC     ?= $(SYNTH_SYNC_ROOT)/syn/lhn_sync.sdc

.PHONY: synth-sync

# Each size gets its own file list, with the size's configuration package first
synth-sync:
	@mkdir -p $(SYNTH_SYNC_BUILD)
	@cd $(SYNTH_SYNC_ROOT) && for size in $(SYNTH_SYNC_SIZES); do \
	  list=$(SYNTH_SYNC_BUILD)/sync_$$size.f; \
	  printf '%s\n' rtl/pkg/$${size}_cfg_pkg.sv rtl/pkg/lhn_pkg.sv '-f rtl/sync/sync.f' > $$list; \
	  $(MAKE) --no-print-directory -f syn/synth.mk synth SYN_NAME=sync_$$size SYN_TOP=lhn_sync \
	    SYN_FILE_LIST=$$list SYN_SDC=$(SYNTH_SYNC_SDC) SYN_THREADS=$(SYNTH_SYNC_THREADS) || exit 1; \
	done
