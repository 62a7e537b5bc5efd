# Unit tests of the barrier and queue-lock unit, included from the top Makefile. Every
# test runs on the simulator in the lhn36 (64 entries) and layout (16 entries) builds
# and on Verilator in lhn36, and prints one PASS or FAIL line with the tool, build and
# test. The sync_model_ tests run tb_sync_model, a second bench with its own model of
# the waiter table. A failure listed in dv/tb/known_failures.txt is reported but does
# not fail test-sync. lint-sync and elab-sync check the unit alone, for every build,
# until the unit joins the builds' file lists.

SYNC_TESTS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
SYNC_TESTS_DIR := $(patsubst %/,%,$(dir $(SYNC_TESTS_MK)))
SYNC_TESTS_ROOT := $(abspath $(SYNC_TESTS_DIR)/../../..)

ifndef SIM
include $(SYNC_TESTS_ROOT)/tools/tools.mk
endif

SYNC_TESTS_BUILD ?= $(SYNC_TESTS_ROOT)/build/unit/sync
SYNC_TESTS_SEED ?= 1
SYNC_TESTS_JOBS ?= 3

sync_tests := sync_lock sync_barrier sync_full sync_cancel sync_quarantine sync_poison \
  sync_reset sync_random sync_rate sync_window sync_random_fast sync_release_forward
sync_model_tests := sync_model_lock sync_model_barrier sync_model_full sync_model_cancel \
  sync_model_quarantine sync_model_poison sync_model_reset sync_model_mixed \
  sync_model_random1 sync_model_random2 sync_model_random_full sync_model_lookup_barrier \
  sync_model_holder_quarantine sync_model_quarantine_same_cycle
sync_sim_configs := lhn36 lhn_layout
sync_verilator_config := lhn36
sync_lint_configs := lhn36 lhn128 lhn_layout

sync_verilator_flags := --binary --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
sync_run_flags := +verilator+seed+$(SYNC_TESTS_SEED) +verilator+rand+reset+2

sync_results_dir := $(SYNC_TESTS_BUILD)/results
sync_verilator_dir := $(SYNC_TESTS_BUILD)/verilator-$(sync_verilator_config)
sync_model_verilator_dir := $(SYNC_TESTS_BUILD)/verilator-model-$(sync_verilator_config)
sync_results := \
  $(foreach test,$(sync_tests),$(sync_results_dir)/verilator-$(sync_verilator_config)__$(test).result) \
  $(foreach config,$(sync_sim_configs),$(foreach test,$(sync_tests),$(sync_results_dir)/sim-$(config)__$(test).result)) \
  $(foreach test,$(sync_model_tests),$(sync_results_dir)/model-verilator-$(sync_verilator_config)__$(test).result) \
  $(foreach config,$(sync_sim_configs),$(foreach test,$(sync_model_tests),$(sync_results_dir)/model-sim-$(config)__$(test).result))
sync_known_failures := $(SYNC_TESTS_ROOT)/dv/tb/known_failures.txt

sync_jobs := $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(SYNC_TESTS_JOBS))

.PHONY: test-sync sync-tests-results sync-tests-force lint-sync elab-sync

test-sync:
	@rm -f $(sync_results)
	@$(MAKE) --no-print-directory -f $(SYNC_TESTS_MK) $(sync_jobs) sync-tests-results
	@cat $(sync_results); \
	passed=$$(cat $(sync_results) | grep -c '^PASS '); \
	failed=$$(cat $(sync_results) | grep -vc '^PASS '); \
	known=$$(grep -v '^#' $(sync_known_failures) | awk 'NF { print $$1 }'); \
	unexpected=0; \
	for name in $$(cat $(sync_results) | grep -v '^PASS ' | awk '{ print $$2 }'); do \
	  if echo "$$known" | grep -qxF "$$name"; then echo "known failure: $$name"; \
	  else unexpected=$$((unexpected + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$unexpected -eq 0 && test $$((passed + failed)) -eq $(words $(sync_results))

sync-tests-results: $(sync_results)

# A test passes only if it built, exited cleanly (no assertion fired) and printed its
# own PASS line
$(sync_verilator_dir)/built: sync-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(SYNC_TESTS_DIR) && $(VERILATOR) $(sync_verilator_flags) \
	  $(SYNC_TESTS_ROOT)/rtl/pkg/$(sync_verilator_config)_cfg_pkg.sv -F sync_tb.f \
	  --top-module tb_sync -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(sync_results_dir)/verilator-$(sync_verilator_config)__%.result: $(sync_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(sync_verilator_dir)/$*.log; \
	if test -f $< && $(sync_verilator_dir)/Vtb_sync $(sync_run_flags) +test=$* > $$log 2>&1 \
	  && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(sync_verilator_config)/$*"; \
	else echo "FAIL verilator/$(sync_verilator_config)/$*"; fi > $@

$(sync_results_dir)/sim-%.result: sync-tests-force
	@mkdir -p $(@D) $(SYNC_TESTS_BUILD)/sim
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(SYNC_TESTS_BUILD)/sim/$*.log; \
	if cd $(SYNC_TESTS_DIR) && $(SIM) $(SYNC_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv \
	  -F sync_tb.f --top tb_sync --seed $(SYNC_TESTS_SEED) +test=$$test > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

$(sync_model_verilator_dir)/built: sync-tests-force
	@mkdir -p $(@D)
	@rm -f $@
	@cd $(SYNC_TESTS_DIR) && $(VERILATOR) $(sync_verilator_flags) \
	  $(SYNC_TESTS_ROOT)/rtl/pkg/$(sync_verilator_config)_cfg_pkg.sv -F sync_model_tb.f \
	  --top-module tb_sync_model -Mdir $(@D) > $(@D)/build.log 2>&1 && touch $@ || true

$(sync_results_dir)/model-verilator-$(sync_verilator_config)__%.result: $(sync_model_verilator_dir)/built
	@mkdir -p $(@D)
	@log=$(sync_model_verilator_dir)/$*.log; \
	if test -f $< && $(sync_model_verilator_dir)/Vtb_sync_model $(sync_run_flags) +test=$* > $$log 2>&1 \
	  && grep -q '^PASS $*$$' $$log; \
	then echo "PASS verilator/$(sync_verilator_config)/$*"; \
	else echo "FAIL verilator/$(sync_verilator_config)/$*"; fi > $@

$(sync_results_dir)/model-sim-%.result: sync-tests-force
	@mkdir -p $(@D) $(SYNC_TESTS_BUILD)/sim-model
	@config=$$(echo $* | sed 's/__.*//'); test=$$(echo $* | sed 's/.*__//'); \
	log=$(SYNC_TESTS_BUILD)/sim-model/$*.log; \
	if cd $(SYNC_TESTS_DIR) && $(SIM) $(SYNC_TESTS_ROOT)/rtl/pkg/$${config}_cfg_pkg.sv \
	  -F sync_model_tb.f --top tb_sync_model --seed $(SYNC_TESTS_SEED) +test=$$test > $$log 2>&1 \
	  && grep -q "^PASS $$test$$" $$log; \
	then echo "PASS sim/$$config/$$test"; else echo "FAIL sim/$$config/$$test"; fi > $@

sync-tests-force:

# The unit alone, with the scoped waiver of sync_lint.vlt for the shared packages. The
# top Makefile runs these with make lint and make elab.
lint-sync:
	@cd $(SYNC_TESTS_ROOT) && for config in $(sync_lint_configs); do \
	  echo "lint sync $$config: verilator"; \
	  $(VERILATOR) --lint-only -Wall --top-module lhn_sync dv/unit/sync/sync_lint.vlt \
	    rtl/pkg/$${config}_cfg_pkg.sv rtl/pkg/lhn_pkg.sv -f rtl/sync/sync.f || exit 1; \
	  echo "lint sync $$config: slang"; \
	  $(SLANG) -q --top lhn_sync rtl/pkg/$${config}_cfg_pkg.sv rtl/pkg/lhn_pkg.sv \
	    -f rtl/sync/sync.f || exit 1; \
	done

elab-sync:
	@cd $(SYNC_TESTS_ROOT) && for config in $(sync_lint_configs); do \
	  echo "elab sync $$config"; \
	  $(SYNTH_LINT) --top lhn_sync rtl/pkg/$${config}_cfg_pkg.sv rtl/pkg/lhn_pkg.sv \
	    $$(cat rtl/sync/sync.f) || exit 1; \
	done
