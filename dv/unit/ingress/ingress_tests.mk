# Unit tests of the ingress and retry-credit manager, included from the top Makefile.
# Every test runs on the simulator in all three builds and on Verilator in lhn36, and
# prints one PASS or FAIL line with the tool, build and test name.

INGRESS_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
INGRESS_TESTS_DIR := $(patsubst %/,%,$(dir $(INGRESS_TESTS_MK)))
INGRESS_TESTS_ROOT := $(abspath $(INGRESS_TESTS_DIR)/../../..)

ifndef SIM
include $(INGRESS_TESTS_ROOT)/tools/tools.mk
endif

INGRESS_TESTS_BUILD ?= $(INGRESS_TESTS_ROOT)/build/unit/ingress
INGRESS_TESTS_SEED ?= 1
INGRESS_TESTS_JOBS ?= $(shell nproc)

ingress_tests := ingress_random ingress_saturate ingress_reserve ingress_errors \
  ingress_quarantine ingress_reset ingress_dr07 ingress_grant_limit
ingress_sim_configs := lhn36 lhn128 lhn_layout
ingress_verilator_config := lhn36

# The runs are short, so the C++ is built without optimization to save build time
ingress_verilator_flags := --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
ingress_run_flags := +verilator+seed+$(INGRESS_TESTS_SEED) +verilator+rand+reset+2

ingress_results_dir := $(INGRESS_TESTS_BUILD)/results
ingress_verilator_dir := $(INGRESS_TESTS_BUILD)/verilator-$(ingress_verilator_config)
ingress_results := \
  $(foreach test,$(ingress_tests),$(ingress_results_dir)/verilator-$(ingress_verilator_config)__$(test).result) \
  $(foreach config,$(ingress_sim_configs),$(foreach test,$(ingress_tests),$(ingress_results_dir)/sim-$(config)__$(test).result))

ingress_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(INGRESS_TESTS_JOBS))

.PHONY: test-ingress ingress-tests-results ingress-tests-force

test-ingress:
	@rm -f $(ingress_results)
	@$(MAKE) --no-print-directory -f $(INGRESS_TESTS_MK) $(ingress_jobs) ingress-tests-results
	@cat $(ingress_results); \
	passed=$$(cat $(ingress_results) | grep -c '^PASS '); \
	failed=$$(cat $(ingress_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(ingress_results))

ingress-tests-results: $(ingress_results)

# A test passes only if it built, exited cleanly and printed its own PASS line
$(ingress_verilator_dir)/built: ingress-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(INGRESS_TESTS_DIR) && $(VERILATOR) $(ingress_verilator_flags) \
	  $(INGRESS_TESTS_ROOT)/rtl/pkg/$(ingress_verilator_config)_cfg_pkg.sv -F ingress.f \
	  --top-module tb_ingress -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(ingress_results_dir)/verilator-$(ingress_verilator_config)__%.result: $(ingress_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(ingress_verilator_dir)/$*.log; \
	if test -f $< && $(ingress_verilator_dir)/Vtb_ingress $(ingress_run_flags) +test=$* > $$log 2>&1 \
	  && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(ingress_verilator_config)/$*"; \
	else echo "FAIL verilator/$(ingress_verilator_config)/$*"; fi > $@

$(ingress_results_dir)/sim-%.result: ingress-tests-force
	@mkdir -p $(@D) $(INGRESS_TESTS_BUILD)/sim
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(INGRESS_TESTS_BUILD)/sim/$*.log; \
	if cd $(INGRESS_TESTS_DIR) && $(SIM) $(INGRESS_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv \
	  -F ingress.f --top tb_ingress --seed $(INGRESS_TESTS_SEED) +test=$$test > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

ingress-tests-force:
