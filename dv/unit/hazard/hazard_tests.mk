# Unit tests of the line hazard unit, included from the top Makefile. Every test runs on
# the simulator in the lhn36 and 16-tracker layout builds and in a 4-tracker bench build,
# and on Verilator in lhn36, and prints one PASS or FAIL line with the tool, build and
# test name.

HAZARD_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
HAZARD_TESTS_DIR := $(patsubst %/,%,$(dir $(HAZARD_TESTS_MK)))
HAZARD_TESTS_ROOT := $(abspath $(HAZARD_TESTS_DIR)/../../..)

ifndef SIM
include $(HAZARD_TESTS_ROOT)/tools/tools.mk
endif

HAZARD_TESTS_BUILD ?= $(HAZARD_TESTS_ROOT)/build/unit/hazard
HAZARD_TESTS_SEED ?= 1
HAZARD_TESTS_JOBS ?= $(shell nproc)

hazard_tests := hazard_directed hazard_random hazard_one_line hazard_reset hazard_cache hazard_victim \
  hazard_reduce
hazard_sim_configs := lhn36 lhn_layout hazard4
hazard_verilator_config := lhn36

# The runs are short, so the C++ is built without optimization to save build time
hazard_verilator_flags := --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
hazard_run_flags := +verilator+seed+$(HAZARD_TESTS_SEED) +verilator+rand+reset+2

hazard_results_dir := $(HAZARD_TESTS_BUILD)/results
hazard_verilator_dir := $(HAZARD_TESTS_BUILD)/verilator-$(hazard_verilator_config)
hazard_results := \
  $(foreach test,$(hazard_tests),$(hazard_results_dir)/verilator-$(hazard_verilator_config)__$(test).result) \
  $(foreach config,$(hazard_sim_configs),$(foreach test,$(hazard_tests),$(hazard_results_dir)/sim-$(config)__$(test).result))

hazard_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(HAZARD_TESTS_JOBS))

.PHONY: test-hazard hazard-tests-results hazard-tests-force

test-hazard:
	@rm -f $(hazard_results)
	@$(MAKE) --no-print-directory -f $(HAZARD_TESTS_MK) $(hazard_jobs) hazard-tests-results
	@cat $(hazard_results); \
	passed=$$(cat $(hazard_results) | grep -c '^PASS '); \
	failed=$$(cat $(hazard_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(hazard_results))

hazard-tests-results: $(hazard_results)

# A test passes only if it built, exited cleanly and printed its own PASS line
$(hazard_verilator_dir)/built: hazard-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(HAZARD_TESTS_DIR) && $(VERILATOR) $(hazard_verilator_flags) \
	  $(HAZARD_TESTS_ROOT)/rtl/pkg/$(hazard_verilator_config)_cfg_pkg.sv -F hazard.f \
	  --top-module tb_hazard -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(hazard_results_dir)/verilator-$(hazard_verilator_config)__%.result: $(hazard_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(hazard_verilator_dir)/$*.log; \
	if test -f $< && $(hazard_verilator_dir)/Vtb_hazard $(hazard_run_flags) +test=$* > $$log 2>&1 \
	  && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(hazard_verilator_config)/$*"; \
	else echo "FAIL verilator/$(hazard_verilator_config)/$*"; fi > $@

$(hazard_results_dir)/sim-%.result: hazard-tests-force
	@mkdir -p $(@D) $(HAZARD_TESTS_BUILD)/sim
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(HAZARD_TESTS_BUILD)/sim/$*.log; \
	cfg=$(HAZARD_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv; \
	test -f $$cfg || cfg=$(HAZARD_TESTS_DIR)/$${config}_cfg_pkg.sv; \
	if cd $(HAZARD_TESTS_DIR) && $(SIM) $$cfg \
	  -F hazard.f --top tb_hazard --seed $(HAZARD_TESTS_SEED) +test=$$test > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

hazard-tests-force:
