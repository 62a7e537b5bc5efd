# Line and branch coverage of rtl/ over the unit benches and the lhn36 and lhn128
# top-level suites, merged and tabulated per unit

COV_BUILD := build/coverage
COV_JOBS ?= $(shell nproc)
# A checker function called inside $past gets a counter, which Verilator warns of
COV_VFLAGS := --coverage-line -Wno-SIDEEFFECT
COV_TABLE := python3 dv/coverage/coverage_table.py --tool $(VERILATOR_COVERAGE) \
  --exclusions dv/coverage/exclusions.tsv --merged $(COV_BUILD)/coverage.dat

.PHONY: coverage coverage-check coverage-units coverage-report

# A unit bench built with counters: $(1) name, $(2) folder to build in, $(3) Verilator
# arguments, $(4) binary
define COV_BENCH
$(call COV_BENCH_STRIPPED,$(strip $(1)),$(strip $(2)),$(3),$(strip $(4)))
endef

define COV_BENCH_STRIPPED
$(COV_BUILD)/unit/$(1)/obj/built:
	@rm -rf $$(@D) && mkdir -p $$(@D)
	cd $(2) && $(VERILATOR) $(3) $(COV_VFLAGS) -Mdir $(abspath $(COV_BUILD))/unit/$(1)/obj \
	  > $(abspath $(COV_BUILD))/unit/$(1)/build.log 2>&1
	touch $$@
COV_BIN_$(1) := $(COV_BUILD)/unit/$(1)/obj/$(4)
endef

# One test of a bench: $(1) bench, $(2) test, $(3) run arguments. A failing test still
# writes its file and fails its own suite in make test, so it is only reported here.
define COV_RUN
$(call COV_RUN_STRIPPED,$(strip $(1)),$(strip $(2)),$(3))
endef

define COV_RUN_STRIPPED
$(COV_BUILD)/unit/$(1)/$(2).dat: $(COV_BUILD)/unit/$(1)/obj/built
	@rm -f $$@
	@$$(COV_BIN_$(1)) $(3) +verilator+coverage+file+$$@ > $(COV_BUILD)/unit/$(1)/$(2).log 2>&1 \
	  || echo "coverage: unit test $(1) $(2) failed, see $(COV_BUILD)/unit/$(1)/$(2).log"
COV_UNIT_DATS += $(COV_BUILD)/unit/$(1)/$(2).dat
endef

# common blocks, one bench per test (the checker self-tests hold no RTL of rtl/)
$(foreach test,$(filter-out checkers,$(common_test_tests)),$(eval $(call COV_BENCH,common_$(test),\
  $(COMMON_TESTS_SRC),$(common_test_verilator_flags) $(common_test_extra_$(test)) \
  -F $(common_test_list_$(test)) --top-module $(common_test_top_$(test)),V$(common_test_top_$(test)))))
$(foreach test,$(filter-out checkers,$(common_test_tests)),$(eval $(call COV_RUN,common_$(test),\
  $(test),$(common_test_verilator_run_flags))))

# directory, ingress, hazard and atomic ALU benches in lhn36
$(eval $(call COV_BENCH,dir,$(DIR_TESTS_SRC),$(dir_verilator_flags) \
  $(call dir_sources,lhn36) --top-module dir_tb,Vdir_tb))
$(foreach test,$(dir_tests),$(eval $(call COV_RUN,dir,$(test),$(dir_verilator_run_flags) +test=$(test))))

$(eval $(call COV_BENCH,ingress,$(INGRESS_TESTS_DIR),$(ingress_verilator_flags) \
  $(INGRESS_TESTS_ROOT)/rtl/pkg/lhn36_cfg_pkg.sv -F ingress.f --top-module tb_ingress,Vtb_ingress))
$(foreach test,$(ingress_tests),$(eval $(call COV_RUN,ingress,$(test),$(ingress_run_flags) +test=$(test))))

$(eval $(call COV_BENCH,hazard,$(HAZARD_TESTS_DIR),$(hazard_verilator_flags) \
  $(HAZARD_TESTS_ROOT)/rtl/pkg/lhn36_cfg_pkg.sv -F hazard.f --top-module tb_hazard,Vtb_hazard))
$(foreach test,$(hazard_tests),$(eval $(call COV_RUN,hazard,$(test),$(hazard_run_flags) +test=$(test))))

$(eval $(call COV_BENCH,amo_alu,$(AMO_ALU_TESTS_DIR),$(amo_alu_verilator_flags) \
  $(AMO_ALU_TESTS_ROOT)/rtl/pkg/lhn36_cfg_pkg.sv -F amo_alu.f --top-module tb_amo_alu,Vtb_amo_alu))
$(foreach test,$(amo_alu_tests),$(eval $(call COV_RUN,amo_alu,$(test),$(amo_alu_run_flags) \
  +test=$(test) +vectors=$(AMO_ALU_VECTORS)/$(test).txt)))

# the sync unit's two benches in lhn36
$(eval $(call COV_BENCH,sync,$(SYNC_TESTS_DIR),$(sync_verilator_flags) \
  $(SYNC_TESTS_ROOT)/rtl/pkg/lhn36_cfg_pkg.sv -F sync_tb.f --top-module tb_sync,Vtb_sync))
$(foreach test,$(sync_tests),$(eval $(call COV_RUN,sync,$(test),$(sync_run_flags) +test=$(test))))

$(eval $(call COV_BENCH,sync_model,$(SYNC_TESTS_DIR),$(sync_verilator_flags) \
  $(SYNC_TESTS_ROOT)/rtl/pkg/lhn36_cfg_pkg.sv -F sync_model_tb.f --top-module tb_sync_model,\
  Vtb_sync_model))
$(foreach test,$(sync_model_tests),$(eval $(call COV_RUN,sync_model,$(test),$(sync_run_flags) \
  +test=$(test))))

coverage-units: $(COV_UNIT_DATS)

# A top-level suite is named by its binary and folder, and every test the binary lists
# must have left its file there.
coverage-report:
	@mkdir -p $(COV_BUILD)
	@$(COV_TABLE) --annotate $(COV_BUILD)/annotated --missed $(COV_BUILD)/missed.txt \
	  --suite $(TB_BUILD)/cov_obj/Vlhn_top=$(TB_BUILD)/cov \
	  --suite $(TB_BUILD)/lhn128/cov_obj/Vlhn_top=$(TB_BUILD)/lhn128/cov \
	  $(COV_UNIT_DATS) > $(COV_BUILD)/coverage_table.txt; \
	  status=$$?; cat $(COV_BUILD)/coverage_table.txt; exit $$status

# The unit benches and the table, over the files of the last top-level coverage runs.
# The benches build in the caller's jobs when there are any.
COV_UNIT_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(COV_JOBS))

.PHONY: coverage-units-fresh

coverage-units-fresh:
	rm -rf $(COV_BUILD)/unit
	$(MAKE) --no-print-directory $(COV_UNIT_JOBS) coverage-units

coverage-check: coverage-units-fresh
	$(MAKE) --no-print-directory coverage-report

# A failing top-level test fails make test, here it only leaves its coverage file.
coverage:
	-$(MAKE) --no-print-directory TB_JOBS=$(COV_JOBS) test-top-cov
	-$(MAKE) --no-print-directory TB_JOBS=$(COV_JOBS) test-top-cov-lhn128
	$(MAKE) --no-print-directory coverage-check
