# Unit tests of the line reduction lanes, included from the top Makefile. Every test
# runs one vector file of dv/tests/cases on the simulator in the lhn36 and layout
# builds and on Verilator in lhn36, and prints one PASS or FAIL line with the tool,
# build and test. lint-lanes and elab-lanes check the unit alone, for every build,
# until the line cache instantiates it.

AMO_LANES_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
AMO_LANES_TESTS_DIR := $(patsubst %/,%,$(dir $(AMO_LANES_TESTS_MK)))
AMO_LANES_TESTS_ROOT := $(abspath $(AMO_LANES_TESTS_DIR)/../../..)

ifndef SIM
include $(AMO_LANES_TESTS_ROOT)/tools/tools.mk
endif

AMO_LANES_TESTS_BUILD ?= $(AMO_LANES_TESTS_ROOT)/build/unit/amo_lanes
AMO_LANES_TESTS_SEED ?= 1
AMO_LANES_TESTS_JOBS ?= 3
AMO_LANES_VECTORS := $(AMO_LANES_TESTS_ROOT)/dv/tests/cases

amo_lanes_tests := amo_lanes_int amo_lanes_fminmax amo_lanes_fadd64 amo_lanes_fadd32 \
  amo_lanes_select amo_lanes_forward amo_lanes_short_block amo_lanes_reset
amo_lanes_sim_configs := lhn36 lhn_layout
amo_lanes_verilator_config := lhn36
amo_lanes_lint_configs := lhn36 lhn128 lhn_layout

# the unit's sources below the root, in compile order
amo_lanes_rtl := rtl/pkg/lhn_pkg.sv rtl/amo/lhn_amo_add.sv \
  rtl/amo/lhn_amo_int.sv rtl/amo/lhn_amo_fminmax.sv rtl/amo/lhn_amo_fadd.sv \
  rtl/amo/lhn_amo_lanes_word.sv rtl/amo/lhn_amo_lanes_fadd.sv rtl/amo/lhn_amo_lanes.sv

amo_lanes_verilator_flags := --binary --assert --timing -Wno-fatal --x-assign unique \
  --x-initial unique -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
amo_lanes_run_flags := +verilator+seed+$(AMO_LANES_TESTS_SEED) +verilator+rand+reset+2

amo_lanes_results_dir := $(AMO_LANES_TESTS_BUILD)/results
amo_lanes_verilator_dir := $(AMO_LANES_TESTS_BUILD)/verilator-$(amo_lanes_verilator_config)
amo_lanes_results := \
  $(foreach test,$(amo_lanes_tests),$(amo_lanes_results_dir)/verilator-$(amo_lanes_verilator_config)__$(test).result) \
  $(foreach config,$(amo_lanes_sim_configs),$(foreach test,$(amo_lanes_tests),$(amo_lanes_results_dir)/sim-$(config)__$(test).result))

amo_lanes_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(AMO_LANES_TESTS_JOBS))

.PHONY: test-amo-lanes amo-lanes-tests-results amo-lanes-tests-force lint-lanes elab-lanes

test-amo-lanes:
	@rm -f $(amo_lanes_results)
	@$(MAKE) --no-print-directory -f $(AMO_LANES_TESTS_MK) $(amo_lanes_jobs) amo-lanes-tests-results
	@cat $(amo_lanes_results); \
	passed=$$(cat $(amo_lanes_results) | grep -c '^PASS '); \
	failed=$$(cat $(amo_lanes_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(amo_lanes_results))

amo-lanes-tests-results: $(amo_lanes_results)

# A test passes only if it built, exited cleanly and printed its own PASS line
$(amo_lanes_verilator_dir)/built: amo-lanes-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(AMO_LANES_TESTS_DIR) && $(VERILATOR) $(amo_lanes_verilator_flags) \
	  $(AMO_LANES_TESTS_ROOT)/rtl/pkg/$(amo_lanes_verilator_config)_cfg_pkg.sv -F amo_lanes.f \
	  --top-module tb_amo_lanes -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(amo_lanes_results_dir)/verilator-$(amo_lanes_verilator_config)__%.result: $(amo_lanes_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(amo_lanes_verilator_dir)/$*.log; \
	vectors=$(AMO_LANES_VECTORS)/$*.txt; \
	if test -f $< && $(amo_lanes_verilator_dir)/Vtb_amo_lanes $(amo_lanes_run_flags) +test=$* \
	  +vectors=$$vectors > $$log 2>&1 && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(amo_lanes_verilator_config)/$*"; \
	else echo "FAIL verilator/$(amo_lanes_verilator_config)/$*"; fi > $@

$(amo_lanes_results_dir)/sim-%.result: amo-lanes-tests-force
	@mkdir -p $(@D) $(AMO_LANES_TESTS_BUILD)/sim
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(AMO_LANES_TESTS_BUILD)/sim/$*.log; \
	if cd $(AMO_LANES_TESTS_DIR) && $(SIM) $(AMO_LANES_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv \
	  -F amo_lanes.f --top tb_amo_lanes --seed $(AMO_LANES_TESTS_SEED) +test=$$test \
	  +vectors=$(AMO_LANES_VECTORS)/$$test.txt > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

amo-lanes-tests-force:

# The unit alone, with the scoped waivers of amo_lanes_lint.vlt
lint-lanes:
	@cd $(AMO_LANES_TESTS_ROOT) && for config in $(amo_lanes_lint_configs); do \
	  echo "lint lanes $$config: verilator"; \
	  $(VERILATOR) --lint-only -Wall --top-module lhn_amo_lanes dv/unit/amo_lanes/amo_lanes_lint.vlt \
	    rtl/pkg/$${config}_cfg_pkg.sv $(amo_lanes_rtl) || exit 1; \
	  echo "lint lanes $$config: slang"; \
	  $(SLANG) -q --top lhn_amo_lanes rtl/pkg/$${config}_cfg_pkg.sv $(amo_lanes_rtl) || exit 1; \
	done

elab-lanes:
	@cd $(AMO_LANES_TESTS_ROOT) && for config in $(amo_lanes_lint_configs); do \
	  echo "elab lanes $$config"; \
	  $(SYNTH_LINT) --top lhn_amo_lanes rtl/pkg/$${config}_cfg_pkg.sv $(amo_lanes_rtl) || exit 1; \
	done
