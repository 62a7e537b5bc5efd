# Full-size lhn36 synthesis at the slow corner, with the RAMs in macros

SYN_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
SYN_ROOT := $(abspath $(dir $(SYN_MK))/..)

ifndef SYNTH_SCRIPT
include $(SYN_ROOT)/tools/tools.mk
endif

SYN_BUILD ?= $(SYN_ROOT)/build/syn
SYN_NAME ?= lhn36
SYN_TOP ?= lhn_top
SYN_FILE_LIST ?= rtl/$(SYN_NAME).f
SYN_SDC ?= $(SYN_ROOT)/syn/$(SYN_NAME).sdc
SYN_THREADS ?= $(shell nproc)
SYN_PATHS_SHOWN ?= 20
SYN_OUT := $(SYN_BUILD)/$(SYN_NAME)

.PHONY: synth

# The run passes only if synthesis exits cleanly and its summary holds the
# timing section: a worst slack and at least one timed path.
synth:
	@rm -rf $(SYN_OUT)
	@mkdir -p $(SYN_OUT)
	@echo "synth $(SYN_NAME): log in $(SYN_OUT)/synth.log"
	@start=$$(date +%s); \
	cd $(SYN_ROOT) && $(SYNTH_SCRIPT) $(SYN_TOP) $(SYN_FILE_LIST) $(SYN_SDC) $(SYN_OUT) $(SYN_THREADS) \
	  > $(SYN_OUT)/synth.log 2>&1; status=$$?; \
	echo "synth $(SYN_NAME): $$(( $$(date +%s) - start )) s"; \
	if test $$status -ne 0; then tail -n 20 $(SYN_OUT)/synth.log; echo "synth $(SYN_NAME): FAILED"; exit 1; fi
	@summary=$(SYN_OUT)/summary.txt; \
	if ! test -f $$summary || ! grep -q '^worst_setup_slack_ps ' $$summary || ! grep -q '^path ' $$summary; then \
	  echo "synth $(SYN_NAME): FAILED, no timing section in $$summary"; exit 1; \
	fi; \
	grep -v '^path ' $$summary; \
	echo "worst paths (slack ps, start, end):"; \
	grep '^path ' $$summary | head -n $(SYN_PATHS_SHOWN) | sed 's/^path /  /'; \
	echo "synth $(SYN_NAME): done, reports in $(SYN_OUT)"
