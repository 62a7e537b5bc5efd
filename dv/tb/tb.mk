# Top-level testbench: the C++ harness around lhn_top, on Verilator and on the simulator

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_JOBS ?= $(shell nproc)
# Verilator groups the model's fast code in this many files on every machine, so that
# a mutant recompiles a small part of it.
TB_GROUPS ?= 32
TB_FILELIST ?= rtl/lhn36.f
TB_CHECKERS ?= $(sort $(wildcard dv/checkers/*.sv dv/checkers/sync/*.sv))
VERILATOR_COVERAGE ?= verilator_coverage
# testbench monitors bound into the design, beside the checkers
TB_MONITORS := $(addprefix $(TB_DIR)/,lhn_tracker_profile.sv lhn_linebuf_profile.sv \
  lhn_ingress_profile.sv)

TB_SRCS := $(addprefix $(TB_DIR)/,tb_main.cpp env.cpp agent.cpp home_model.cpp \
  ddr_model.cpp msg.cpp common.cpp tests.cpp ram_flip.cpp ras_regs.cpp ras_account.cpp \
  tests_ras.cpp tests_faults.cpp tests_snoop_queue.cpp tracker_profile.cpp tests_coverage.cpp \
  tests_snoop_recovery.cpp)
TB_SRCS += $(addprefix $(TB_DIR)/,amo_ref.cpp home_atomic.cpp tests_atomic.cpp home_sync.cpp \
  tests_sync.cpp)
TB_SRCS += $(TB_DIR)/tests_sync_load.cpp
TB_SRCS += $(addprefix $(TB_DIR)/,home_reduce.cpp tests_reduce.cpp)
TB_SRCS += $(addprefix $(TB_DIR)/,tests_reduce_load.cpp tests_reduce_rd.cpp)
TB_SRCS += $(TB_DIR)/tests_directed.cpp
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv \
  rtl/*/*.f) $(TB_CHECKERS) $(TB_MONITORS)

# victim engine and broadcast sets
TB_VICTIM_SRCS := $(addprefix $(TB_DIR)/,home_victim.cpp tests_victim.cpp flip_plan.cpp)
TB_SRCS += $(TB_VICTIM_SRCS)
TB_DEPS += $(TB_VICTIM_SRCS)

# -Os and -O2 take minutes on some of the generated files, -O1 seconds
TB_OPT_VARS := OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1
TB_OPT := $(addprefix -MAKEFLAGS ,$(TB_OPT_VARS))

# The same options go to Verilator and to the simulator's verilate mode. Verilator
# only generates the model, and the recipe compiles it with $(MAKE), so that the
# compile takes its jobs from the caller's make.
TB_VFLAGS := --cc --exe -j $(TB_GROUPS) --verilate-jobs $(TB_JOBS) --top-module lhn_top --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  +define+LHN_RAM_FLIP_HOOK -f $(TB_FILELIST) $(TB_CHECKERS) $(TB_MONITORS) \
  -CFLAGS "-std=c++17 -I$(abspath $(TB_DIR))" $(TB_OPT) -o Vlhn_top

TB_RUN := python3 $(TB_DIR)/run_tests.py --jobs $(TB_JOBS) --known $(TB_DIR)/known_failures.txt

# FP atomics recorded by the harness, recomputed with softfloat
TB_FP_LOG = +fp_log=$(abspath $(1))/{name}.fp
TB_FP_CHECK := python3 $(TB_DIR)/fp_check.py --known $(TB_DIR)/known_failures.txt

# A short selection rerun from two more random start states, to show that no control
# state depends on its initial value. Each test runs once per seed, as NAME.seed1 and
# NAME.seed2, on the lhn36 build.
TB_XINIT_TESTS := rows_read_shared rows_read_unique rows_clean_unique rows_writeback \
  rows_noncoherent dr05_write_after_write atomic_partial_recall dr12_hot_line_chain \
  dr06_victim_buffer_full victim_keeps_poison ras_registers_reset ras_snoop_lost_once \
  axi_read_errors random_hot.1
TB_XINIT_SEEDS := 7919,104729
TB_COMMA := ,
TB_SPACE := $(subst ,, )

.PHONY: test-top test-top-sim test-top-xinit test-top-cov test-fp test-fp-cov

# the compile of a generated model, logged in its folder
TB_COMPILE_FLAGS := --no-print-directory -f Vlhn_top.mk
TB_COMPILE_FAILED = || { tail -n 30 $(1)/compile.log; exit 1; }

$(TB_BUILD)/obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/obj
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/obj $(abspath $(TB_SRCS))
	$(MAKE) $(TB_COMPILE_FLAGS) -C $(TB_BUILD)/obj $(TB_OPT_VARS) > $(TB_BUILD)/obj/compile.log 2>&1 $(call TB_COMPILE_FAILED,$(TB_BUILD)/obj)

$(TB_BUILD)/sim_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/sim_obj
	$(SIM_VERILATE) $(TB_VFLAGS) --build --build-jobs $(TB_JOBS) --Mdir $(TB_BUILD)/sim_obj $(abspath $(TB_SRCS))

# Line and branch counters only. The counters make the constructors and other slow-path
# functions too large to optimize in time, so only the evaluation code is optimized.
TB_COV_VFLAGS := --coverage-line
TB_COV_OPT_VARS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

$(TB_BUILD)/cov_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/cov_obj
	$(VERILATOR) $(TB_VFLAGS) $(TB_COV_VFLAGS) --Mdir $(TB_BUILD)/cov_obj $(abspath $(TB_SRCS))
	$(MAKE) $(TB_COMPILE_FLAGS) -C $(TB_BUILD)/cov_obj $(TB_COV_OPT_VARS) > $(TB_BUILD)/cov_obj/compile.log 2>&1 $(call TB_COMPILE_FAILED,$(TB_BUILD)/cov_obj)

test-top: $(TB_BUILD)/obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/logs $(call TB_FP_LOG,$(TB_BUILD)/logs)

# The rerun takes the coverage build of test-top-cov, so that make test builds lhn36
# once. Its counters are written aside and are not part of the coverage table.
test-top-xinit: $(TB_BUILD)/cov_obj/Vlhn_top
	rm -rf $(TB_BUILD)/xinit_cov
	mkdir -p $(TB_BUILD)/xinit_cov
	$(TB_RUN) --timeout $(TB_COV_TIMEOUT) --bin $< --logs $(TB_BUILD)/xinit_logs \
	  --only $(subst $(TB_SPACE),$(TB_COMMA),$(strip $(TB_XINIT_TESTS))) --seeds $(TB_XINIT_SEEDS) \
	  +verilator+coverage+file+$(abspath $(TB_BUILD))/xinit_cov/{name}.dat

# reads the records of the last test-top run, it builds and runs nothing itself
test-fp:
	$(TB_FP_CHECK) --bin $(TB_BUILD)/obj/Vlhn_top --logs $(TB_BUILD)/logs

test-top-sim: $(TB_BUILD)/sim_obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/sim_logs

# The suite with line and branch counters, one coverage file per test. The counters
# slow a test down about twofold, so a test gets a longer wall-clock limit than in
# test-top.
TB_COV_TIMEOUT ?= 3600

test-top-cov: $(TB_BUILD)/cov_obj/Vlhn_top
	rm -rf $(TB_BUILD)/cov
	mkdir -p $(TB_BUILD)/cov
	$(TB_RUN) --timeout $(TB_COV_TIMEOUT) --bin $< --logs $(TB_BUILD)/logs \
	  $(call TB_FP_LOG,$(TB_BUILD)/logs) +verilator+coverage+file+$(abspath $(TB_BUILD))/cov/{name}.dat

# the FP records of the last test-top-cov run
test-fp-cov:
	$(TB_FP_CHECK) --bin $(TB_BUILD)/cov_obj/Vlhn_top --logs $(TB_BUILD)/logs

# Suites of make test. Each suite runs in a make of its own, which leaves its log and
# its exit status and time in TEST_LOGS. The harness models are prerequisites of the
# suites that run them, so that the caller's make builds each model once, and a suite
# that reads the results of another waits for it. The coverage table needs the unit
# benches built with counters, which are built and run while the top-level suites run.
TEST_LOGS ?= build/test_logs
TEST_SUITE_NAMES := test-common test-dir test-ingress test-hazard test-amo-alu test-amo-lanes test-sync test-top-cov \
  test-top-xinit test-top-cov-lhn128 test-top-layout test-fp-cov coverage-check

test-suite-test-top-cov: $(TB_BUILD)/cov_obj/Vlhn_top
test-suite-test-top-xinit: $(TB_BUILD)/cov_obj/Vlhn_top
test-suite-test-top-cov-lhn128: $(TB_BUILD)/lhn128/cov_obj/Vlhn_top
test-suite-test-top-layout: $(TB_BUILD)/layout/obj/Vlhn_top
test-suite-test-fp-cov: test-suite-test-top-cov
test-suite-coverage-check: test-suite-test-top-cov test-suite-test-top-cov-lhn128 test-step-coverage-units

TEST_TARGET_coverage-check := coverage-report
TEST_FIRST_LOG_coverage-check := $(TEST_LOGS)/coverage-units.txt

.PHONY: $(addprefix test-suite-,$(TEST_SUITE_NAMES)) test-step-coverage-units

define TEST_SUITE_RULE
test-suite-$(1):
	@mkdir -p $(TEST_LOGS)
	@start=$$$$(date +%s); \
	{ $(if $(TEST_FIRST_LOG_$(1)),cat $(TEST_FIRST_LOG_$(1));) \
	  $$(MAKE) --no-print-directory $(or $(TEST_TARGET_$(1)),$(1)); } > $(TEST_LOGS)/$(1).log 2>&1; \
	status=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	echo "$$$$status $$$$seconds" > $(TEST_LOGS)/$(1).status; \
	echo "suite $(1): $$$$seconds s, exit $$$$status"
endef
$(foreach suite,$(TEST_SUITE_NAMES),$(eval $(call TEST_SUITE_RULE,$(suite))))

test-step-coverage-units:
	@mkdir -p $(TEST_LOGS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory coverage-units-fresh > $(TEST_LOGS)/coverage-units.txt 2>&1; \
	status=$$?; echo "coverage units: $$(( $$(date +%s) - start )) s, exit $$status"

include $(TB_DIR)/builds.mk
