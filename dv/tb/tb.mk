# Top-level testbench: the C++ harness around lhn_top, on Verilator and on the simulator

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_JOBS ?= 8
TB_FILELIST ?= rtl/lhn36.f
TB_CHECKERS ?= $(sort $(wildcard dv/checkers/*.sv))
VERILATOR_COVERAGE ?= verilator_coverage

TB_SRCS := $(addprefix $(TB_DIR)/,tb_main.cpp env.cpp agent.cpp home_model.cpp \
  ddr_model.cpp msg.cpp common.cpp tests.cpp ram_flip.cpp ras_regs.cpp ras_account.cpp \
  tests_ras.cpp tests_faults.cpp tests_coverage.cpp)
TB_SRCS += $(addprefix $(TB_DIR)/,amo_ref.cpp home_atomic.cpp tests_atomic.cpp)
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv \
  rtl/*/*.f) $(TB_CHECKERS)

# victim engine and broadcast sets
TB_VICTIM_SRCS := $(addprefix $(TB_DIR)/,home_victim.cpp tests_victim.cpp flip_plan.cpp)
TB_SRCS += $(TB_VICTIM_SRCS)
TB_DEPS += $(TB_VICTIM_SRCS)

# -Os and -O2 take minutes on some of the generated files, -O1 seconds
TB_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# the same options go to Verilator and to the simulator's verilate mode
TB_VFLAGS := --cc --exe --build -j $(TB_JOBS) --top-module lhn_top --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  +define+LHN_RAM_FLIP_HOOK -f $(TB_FILELIST) $(TB_CHECKERS) \
  -CFLAGS "-std=c++17 -I$(abspath $(TB_DIR))" $(TB_OPT) -o Vlhn_top

TB_RUN := python3 $(TB_DIR)/run_tests.py --jobs $(TB_JOBS) --known $(TB_DIR)/known_failures.txt

# FP atomics recorded by the harness, recomputed with softfloat
TB_FP_LOG = +fp_log=$(abspath $(1))/{name}.fp
TB_FP_CHECK := python3 $(TB_DIR)/fp_check.py --known $(TB_DIR)/known_failures.txt

.PHONY: test-top test-top-sim test-top-cov test-fp test-fp-cov

$(TB_BUILD)/obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/obj
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/obj $(abspath $(TB_SRCS))

$(TB_BUILD)/sim_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/sim_obj
	$(SIM_VERILATE) $(TB_VFLAGS) --Mdir $(TB_BUILD)/sim_obj $(abspath $(TB_SRCS))

# Line and branch counters only. They make a few generated functions too large to
# optimize in time, so the coverage builds compile without optimization.
TB_COV_VFLAGS := --coverage-line -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

$(TB_BUILD)/cov_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/cov_obj
	$(VERILATOR) $(TB_VFLAGS) $(TB_COV_VFLAGS) --Mdir $(TB_BUILD)/cov_obj $(abspath $(TB_SRCS))

test-top: $(TB_BUILD)/obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/logs $(call TB_FP_LOG,$(TB_BUILD)/logs)

# reads the records of the last test-top run, it builds and runs nothing itself
test-fp:
	$(TB_FP_CHECK) --bin $(TB_BUILD)/obj/Vlhn_top --logs $(TB_BUILD)/logs

test-top-sim: $(TB_BUILD)/sim_obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/sim_logs

# The suite with line and branch counters, one coverage file per test. It runs at -O0,
# so a test gets a longer wall-clock limit than in test-top.
TB_COV_TIMEOUT ?= 3600

test-top-cov: $(TB_BUILD)/cov_obj/Vlhn_top
	rm -rf $(TB_BUILD)/cov
	mkdir -p $(TB_BUILD)/cov
	$(TB_RUN) --timeout $(TB_COV_TIMEOUT) --bin $< --logs $(TB_BUILD)/logs \
	  $(call TB_FP_LOG,$(TB_BUILD)/logs) +verilator+coverage+file+$(abspath $(TB_BUILD))/cov/{name}.dat

# the FP records of the last test-top-cov run
test-fp-cov:
	$(TB_FP_CHECK) --bin $(TB_BUILD)/cov_obj/Vlhn_top --logs $(TB_BUILD)/logs

include $(TB_DIR)/builds.mk
