# Top-level testbench: the C++ harness around lhn_top, on Verilator and on the simulator

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_JOBS ?= 8
TB_FILELIST ?= rtl/lhn36.f
TB_CHECKERS ?= $(sort $(wildcard dv/checkers/*.sv))
VERILATOR_COVERAGE ?= verilator_coverage
# testbench monitors bound into the design, beside the checkers
TB_MONITORS := $(addprefix $(TB_DIR)/,lhn_tracker_profile.sv lhn_linebuf_profile.sv \
  lhn_ingress_profile.sv)

TB_SRCS := $(addprefix $(TB_DIR)/,tb_main.cpp env.cpp agent.cpp home_model.cpp \
  ddr_model.cpp msg.cpp common.cpp tests.cpp ram_flip.cpp ras_regs.cpp ras_account.cpp \
  tests_ras.cpp tests_faults.cpp tracker_profile.cpp tests_coverage.cpp)
TB_SRCS += $(addprefix $(TB_DIR)/,amo_ref.cpp home_atomic.cpp tests_atomic.cpp)
TB_DEPS := $(TB_SRCS) $(wildcard $(TB_DIR)/*.h) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv \
  rtl/*/*.f) $(TB_CHECKERS) $(TB_MONITORS)

# victim engine and broadcast sets
TB_VICTIM_SRCS := $(addprefix $(TB_DIR)/,home_victim.cpp tests_victim.cpp flip_plan.cpp)
TB_SRCS += $(TB_VICTIM_SRCS)
TB_DEPS += $(TB_VICTIM_SRCS)

# -Os and -O2 take minutes on some of the generated files, -O1 seconds
TB_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# the same options go to Verilator and to the simulator's verilate mode
TB_VFLAGS := --cc --exe --build -j $(TB_JOBS) --top-module lhn_top --assert \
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

$(TB_BUILD)/obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/obj
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/obj $(abspath $(TB_SRCS))

$(TB_BUILD)/sim_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/sim_obj
	$(SIM_VERILATE) $(TB_VFLAGS) --Mdir $(TB_BUILD)/sim_obj $(abspath $(TB_SRCS))

# Line and branch counters only. The counters make the constructors and other slow-path
# functions too large to optimize in time, so only the evaluation code is optimized.
TB_COV_VFLAGS := --coverage-line -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

$(TB_BUILD)/cov_obj/Vlhn_top: $(TB_DEPS)
	mkdir -p $(TB_BUILD)/cov_obj
	$(VERILATOR) $(TB_VFLAGS) $(TB_COV_VFLAGS) --Mdir $(TB_BUILD)/cov_obj $(abspath $(TB_SRCS))

test-top: $(TB_BUILD)/obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/logs $(call TB_FP_LOG,$(TB_BUILD)/logs)

test-top-xinit: $(TB_BUILD)/obj/Vlhn_top
	$(TB_RUN) --bin $< --logs $(TB_BUILD)/xinit_logs --only $(subst $(TB_SPACE),$(TB_COMMA),$(strip $(TB_XINIT_TESTS))) \
	  --seeds $(TB_XINIT_SEEDS)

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

include $(TB_DIR)/builds.mk
