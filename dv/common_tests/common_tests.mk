# Unit tests and lint of rtl/common, included from the top Makefile.
# Every test runs on Verilator and on the simulator, and prints one line,
# PASS or FAIL, with the tool and test name.

COMMON_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
COMMON_TESTS_DIR := $(patsubst %/,%,$(dir $(COMMON_TESTS_MK)))
COMMON_TESTS_ROOT := $(abspath $(COMMON_TESTS_DIR)/../..)

ifndef SIM
include $(COMMON_TESTS_ROOT)/tools/tools.mk
endif

COMMON_TESTS_BUILD ?= $(COMMON_TESTS_ROOT)/build/common_tests
COMMON_TESTS_SEED ?= 1
COMMON_TESTS_JOBS ?= $(shell nproc)
COMMON_TESTS_SRC := $(COMMON_TESTS_ROOT)/dv/common_tests
COMMON_RTL := $(COMMON_TESTS_ROOT)/rtl/common

# Testbenches: file list, top and extra build inputs
common_test_tests := secded fifo rr_arb ffs ram ram_flip reset_sync checkers

common_test_list_secded := secded.f
common_test_list_fifo := fifo.f
common_test_list_rr_arb := rr_arb.f
common_test_list_ffs := ffs.f
common_test_list_ram := ram.f
common_test_list_ram_flip := ram.f
common_test_list_reset_sync := reset_sync.f
common_test_list_checkers := checkers.f

common_test_top_secded := tb_secded
common_test_top_fifo := tb_fifo
common_test_top_rr_arb := tb_rr_arb
common_test_top_ffs := tb_ffs
common_test_top_ram := tb_ram
common_test_top_ram_flip := tb_ram
common_test_top_reset_sync := tb_reset_sync
common_test_top_checkers := tb_checkers

common_test_extra_ram_flip := +define+LHN_RAM_FLIP_HOOK $(COMMON_TESTS_SRC)/lhn_ram_flip.c

# Checker self-test faults and the report each must raise. The last two need
# unknown values, so they run on the four-state simulator only.
common_test_faults := hs_valid_drop hs_data_change fifo_ready_full fifo_valid_empty \
  fifo_count_range fifo_count_step fifo_order arb_onehot arb_outside arb_valid \
  arb_index arb_starve
common_test_faults_four_state := hs_unknown fifo_unknown

common_test_message_hs_valid_drop := handshake: valid dropped before ready
common_test_message_hs_data_change := handshake: data changed before ready
common_test_message_hs_unknown := handshake: valid or ready unknown
common_test_message_fifo_ready_full := fifo: push_ready 1 with count 4
common_test_message_fifo_valid_empty := fifo: pop_valid 1 with count 0
common_test_message_fifo_count_range := fifo: count 5 above depth 4
common_test_message_fifo_count_step := does not follow push and pop
common_test_message_fifo_order := fifo: popped
common_test_message_fifo_unknown := fifo: control unknown
common_test_message_arb_onehot := not one-hot
common_test_message_arb_outside := outside req
common_test_message_arb_valid := arb: grant_valid
common_test_message_arb_index := arb: grant_index
common_test_message_arb_starve := passed over 4 times

common_test_verilator_flags := --binary --assert --timing -Wall --x-assign unique --x-initial unique
common_test_verilator_run_flags := +verilator+seed+$(COMMON_TESTS_SEED) +verilator+rand+reset+2

common_test_results := $(COMMON_TESTS_BUILD)/results
common_test_all_results := \
  $(foreach test,$(common_test_tests),$(common_test_results)/verilator-$(test).result $(common_test_results)/sim-$(test).result) \
  $(foreach fault,$(common_test_faults),$(common_test_results)/verilator-fault-$(fault).result) \
  $(foreach fault,$(common_test_faults) $(common_test_faults_four_state),$(common_test_results)/sim-fault-$(fault).result)

.PHONY: test-common lint-common common-tests-results common-tests-force
.SECONDARY: $(foreach test,$(common_test_tests),$(COMMON_TESTS_BUILD)/verilator/$(test)/built)

# The Verilator builds dominate the time, so they run in parallel even when
# the caller's make does not.
common_test_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(COMMON_TESTS_JOBS))

test-common:
	@rm -f $(common_test_all_results)
	@$(MAKE) --no-print-directory -f $(COMMON_TESTS_MK) $(common_test_jobs) common-tests-results
	@cat $(common_test_all_results); \
	passed=$$(cat $(common_test_all_results) | grep -c '^PASS '); \
	failed=$$(cat $(common_test_all_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(common_test_all_results))

common-tests-results: $(common_test_all_results)

# A test passes only if it builds, exits cleanly and prints its own PASS line
$(COMMON_TESTS_BUILD)/verilator/%/built: common-tests-force
	@mkdir -p $(@D) $(common_test_results)
	@rm -f $@
	@cd $(COMMON_TESTS_SRC) && $(VERILATOR) $(common_test_verilator_flags) $(common_test_extra_$*) \
	  -F $(common_test_list_$*) --top-module $(common_test_top_$*) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  && touch $@ || true

$(common_test_results)/verilator-%.result: $(COMMON_TESTS_BUILD)/verilator/%/built
	@log=$(COMMON_TESTS_BUILD)/verilator/$*/run.log; \
	if test -f $< && $(COMMON_TESTS_BUILD)/verilator/$*/V$(common_test_top_$*) $(common_test_verilator_run_flags) \
	  > $$log 2>&1 && grep -q '^PASS $(common_test_top_$*)$$' $$log; \
	then echo "PASS verilator/$*"; else echo "FAIL verilator/$*"; fi > $@

$(common_test_results)/sim-%.result: common-tests-force
	@mkdir -p $(COMMON_TESTS_BUILD)/sim/$* $(common_test_results)
	@log=$(COMMON_TESTS_BUILD)/sim/$*/run.log; \
	if cd $(COMMON_TESTS_SRC) && $(SIM) $(common_test_extra_$*) -F $(common_test_list_$*) --top $(common_test_top_$*) \
	  --seed $(COMMON_TESTS_SEED) > $$log 2>&1 && grep -q '^PASS $(common_test_top_$*)$$' $$log; \
	then echo "PASS sim/$*"; else echo "FAIL sim/$*"; fi > $@

# A fault passes when the run reached its end and the checker reported it.
# Verilator keeps going after an assertion only under an error limit, and
# then exits 0, so there the report alone decides.
$(common_test_results)/verilator-fault-%.result: $(COMMON_TESTS_BUILD)/verilator/checkers/built
	@log=$(COMMON_TESTS_BUILD)/verilator/checkers/fault-$*.log; \
	$(COMMON_TESTS_BUILD)/verilator/checkers/Vtb_checkers $(common_test_verilator_run_flags) \
	  +verilator+error+limit+100000 +fault=$* > $$log 2>&1; \
	if test -f $< && grep -q 'fault $* injected' $$log && grep -qF '$(common_test_message_$*)' $$log; \
	then echo "PASS verilator/checker-fault-$*"; else echo "FAIL verilator/checker-fault-$*"; fi > $@

$(common_test_results)/sim-fault-%.result: common-tests-force
	@mkdir -p $(COMMON_TESTS_BUILD)/sim/checkers $(common_test_results)
	@log=$(COMMON_TESTS_BUILD)/sim/checkers/fault-$*.log; \
	cd $(COMMON_TESTS_SRC) && $(SIM_FAULT) -F $(common_test_list_checkers) --top tb_checkers \
	  --seed $(COMMON_TESTS_SEED) +fault=$* > $$log 2>&1; status=$$?; \
	if test $$status -ne 0 && grep -q 'fault $* injected' $$log && grep -qF '$(common_test_message_$*)' $$log; \
	then echo "PASS sim/checker-fault-$*"; else echo "FAIL sim/checker-fault-$*"; fi > $@

# Lint of every module in rtl/common as top, with and without the model options
common_test_lint_modules := lhn_secded_enc lhn_secded_dec lhn_ffs lhn_rr_arb lhn_fifo lhn_ram_1p \
  lhn_ram_1r1w lhn_reset_sync
common_test_lint_defines := "" LHN_RAM_FLIP_HOOK LHN_RAM_MACROS

lint-common:
	@failed=0; \
	for module in $(common_test_lint_modules); do \
	  for define in $(common_test_lint_defines); do \
	    vdefine=$${define:++define+$$define}; sdefine=$${define:+-D$$define}; \
	    if $(VERILATOR) --lint-only -Wall $$vdefine -F $(COMMON_RTL)/common.f \
	        --top-module $$module > /dev/null 2>&1 \
	      && $(SLANG) --quiet -Wextra -Werror $$sdefine -F $(COMMON_RTL)/common.f --top $$module > /dev/null 2>&1; \
	    then echo "PASS lint/$$module$${define:+/$$define}"; \
	    else echo "FAIL lint/$$module$${define:+/$$define}"; failed=1; fi; \
	  done; \
	done; \
	test $$failed -eq 0

common-tests-force:
