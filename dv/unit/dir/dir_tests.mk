# Directory pipeline testbench, included from the top Makefile.
# Every test prints one line, PASS or FAIL, with the tool, build and test name.

DIR_TESTS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DIR_TESTS_ROOT := $(abspath $(DIR_TESTS_DIR)/../../..)

ifndef SIM
include $(DIR_TESTS_ROOT)/tools/tools.mk
endif

DIR_TESTS_BUILD ?= $(DIR_TESTS_ROOT)/build/dir/tests
DIR_TESTS_SEED ?= 1
DIR_TESTS_SRC := $(DIR_TESTS_ROOT)/dv/unit/dir

dir_tests := dir_init dir_table dir_same_set_burst dir_busy dir_random dir_flip_single \
  dir_flip_double dir_reset dir_victim dir_victim_hold dir_bcast \
  dir_scrub_behind_lookup

# Verilator runs the shipped build, the simulator runs all three
dir_verilator_builds := lhn36
dir_sim_builds := lhn36 lhn128 lhn_layout

dir_sources = $(DIR_TESTS_ROOT)/rtl/pkg/$(1)_cfg_pkg.sv $(DIR_TESTS_ROOT)/rtl/pkg/lhn_pkg.sv \
  -F dir_tb.f dir_flip.c

# The bench does little work per cycle, so an unoptimized model builds faster
# than an optimized one runs.
dir_verilator_flags := --binary --assert --timing --x-assign unique --x-initial unique \
  +define+LHN_RAM_FLIP_HOOK -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
dir_verilator_run_flags := +verilator+seed+$(DIR_TESTS_SEED) +verilator+rand+reset+2 \
  +seed=$(DIR_TESTS_SEED)
dir_sim_flags := +define+LHN_RAM_FLIP_HOOK --seed $(DIR_TESTS_SEED) +seed=$(DIR_TESTS_SEED)

dir_results := $(DIR_TESTS_BUILD)/results
dir_all_results := \
  $(foreach build,$(dir_verilator_builds),$(foreach test,$(dir_tests),\
    $(dir_results)/verilator-$(build)-$(test).result)) \
  $(foreach build,$(dir_sim_builds),$(foreach test,$(dir_tests),\
    $(dir_results)/sim-$(build)-$(test).result))

.PHONY: test-dir dir-force

test-dir: $(dir_all_results)
	@cat $(dir_all_results); \
	passed=$$(cat $(dir_all_results) | grep -c '^PASS '); \
	failed=$$(cat $(dir_all_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(dir_all_results))

# A test passes only if its model builds, the run exits cleanly and it prints
# its own PASS line.
$(DIR_TESTS_BUILD)/verilator/%/built: dir-force
	@mkdir -p $(@D) $(dir_results)
	@rm -f $@
	@cd $(DIR_TESTS_SRC) && $(VERILATOR) $(dir_verilator_flags) $(call dir_sources,$*) \
	  --top-module dir_tb -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

define dir_verilator_rule
$(dir_results)/verilator-$(1)-%.result: $(DIR_TESTS_BUILD)/verilator/$(1)/built
	@log=$(DIR_TESTS_BUILD)/verilator/$(1)/$$*.log; \
	if test -f $$< && $(DIR_TESTS_BUILD)/verilator/$(1)/Vdir_tb $(dir_verilator_run_flags) \
	  +test=$$* > $$$$log 2>&1 && grep -q '^PASS $$*$$$$' $$$$log; \
	then echo "PASS verilator/$(1)/$$*"; else echo "FAIL verilator/$(1)/$$*"; fi > $$@
endef
$(foreach build,$(dir_verilator_builds),$(eval $(call dir_verilator_rule,$(build))))

define dir_sim_rule
$(dir_results)/sim-$(1)-%.result: dir-force
	@mkdir -p $(DIR_TESTS_BUILD)/sim/$(1) $(dir_results)
	@log=$(DIR_TESTS_BUILD)/sim/$(1)/$$*.log; \
	if cd $(DIR_TESTS_SRC) && $(SIM) $(dir_sim_flags) $(call dir_sources,$(1)) --top dir_tb \
	  +test=$$* > $$$$log 2>&1 && grep -q '^PASS $$*$$$$' $$$$log; \
	then echo "PASS sim/$(1)/$$*"; else echo "FAIL sim/$(1)/$$*"; fi > $$@
endef
$(foreach build,$(dir_sim_builds),$(eval $(call dir_sim_rule,$(build))))

dir-force:
