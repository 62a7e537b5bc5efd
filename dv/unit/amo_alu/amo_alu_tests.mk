# Unit tests of the atomic ALU, included from the top Makefile. Every test runs one
# vector file of dv/tests/cases on the simulator in the lhn36 and layout builds and on
# Verilator in lhn36, and prints one PASS or FAIL line with the tool, build and test.

AMO_ALU_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
AMO_ALU_TESTS_DIR := $(patsubst %/,%,$(dir $(AMO_ALU_TESTS_MK)))
AMO_ALU_TESTS_ROOT := $(abspath $(AMO_ALU_TESTS_DIR)/../../..)

ifndef SIM
include $(AMO_ALU_TESTS_ROOT)/tools/tools.mk
endif

AMO_ALU_TESTS_BUILD ?= $(AMO_ALU_TESTS_ROOT)/build/unit/amo_alu
AMO_ALU_TESTS_SEED ?= 1
AMO_ALU_TESTS_JOBS ?= 3
AMO_ALU_VECTORS := $(AMO_ALU_TESTS_ROOT)/dv/tests/cases

amo_alu_tests := amo_alu_int amo_alu_fminmax amo_alu_fadd32 amo_alu_fadd64 amo_alu_forward \
  amo_alu_errors amo_alu_reset
amo_alu_sim_configs := lhn36 lhn_layout
amo_alu_verilator_config := lhn36

amo_alu_verilator_flags := --binary --assert --timing -Wno-fatal --x-assign unique \
  --x-initial unique -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
amo_alu_run_flags := +verilator+seed+$(AMO_ALU_TESTS_SEED) +verilator+rand+reset+2

amo_alu_results_dir := $(AMO_ALU_TESTS_BUILD)/results
amo_alu_verilator_dir := $(AMO_ALU_TESTS_BUILD)/verilator-$(amo_alu_verilator_config)
amo_alu_results := \
  $(foreach test,$(amo_alu_tests),$(amo_alu_results_dir)/verilator-$(amo_alu_verilator_config)__$(test).result) \
  $(foreach config,$(amo_alu_sim_configs),$(foreach test,$(amo_alu_tests),$(amo_alu_results_dir)/sim-$(config)__$(test).result))

amo_alu_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(AMO_ALU_TESTS_JOBS))

.PHONY: test-amo-alu amo-alu-tests-results amo-alu-tests-force

test-amo-alu:
	@rm -f $(amo_alu_results)
	@$(MAKE) --no-print-directory -f $(AMO_ALU_TESTS_MK) $(amo_alu_jobs) amo-alu-tests-results
	@cat $(amo_alu_results); \
	passed=$$(cat $(amo_alu_results) | grep -c '^PASS '); \
	failed=$$(cat $(amo_alu_results) | grep -vc '^PASS '); \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -eq $(words $(amo_alu_results))

amo-alu-tests-results: $(amo_alu_results)

# A test passes only if it built, exited cleanly and printed its own PASS line
$(amo_alu_verilator_dir)/built: amo-alu-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(AMO_ALU_TESTS_DIR) && $(VERILATOR) $(amo_alu_verilator_flags) \
	  $(AMO_ALU_TESTS_ROOT)/rtl/pkg/$(amo_alu_verilator_config)_cfg_pkg.sv -F amo_alu.f \
	  --top-module tb_amo_alu -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(amo_alu_results_dir)/verilator-$(amo_alu_verilator_config)__%.result: $(amo_alu_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(amo_alu_verilator_dir)/$*.log; \
	vectors=$(AMO_ALU_VECTORS)/$*.txt; \
	if test -f $< && $(amo_alu_verilator_dir)/Vtb_amo_alu $(amo_alu_run_flags) +test=$* \
	  +vectors=$$vectors > $$log 2>&1 && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(amo_alu_verilator_config)/$*"; \
	else echo "FAIL verilator/$(amo_alu_verilator_config)/$*"; fi > $@

$(amo_alu_results_dir)/sim-%.result: amo-alu-tests-force
	@mkdir -p $(@D) $(AMO_ALU_TESTS_BUILD)/sim
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(AMO_ALU_TESTS_BUILD)/sim/$*.log; \
	if cd $(AMO_ALU_TESTS_DIR) && $(SIM) $(AMO_ALU_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv \
	  -F amo_alu.f --top tb_amo_alu --seed $(AMO_ALU_TESTS_SEED) +test=$$test \
	  +vectors=$(AMO_ALU_VECTORS)/$$test.txt > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

amo-alu-tests-force:
