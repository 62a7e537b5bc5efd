# latacunga-hn build and test entry points

include tools/tools.mk

BUILDS    := lhn36 lhn128 lhn_layout
TOP       := lhn_top
BUILD_DIR := build

# Compiler cache for the Verilator models, which Verilator's makefiles take from
# OBJCACHE. It is kept in the build folder, and paths below the tree are hashed relative
# to it, so that the mutants' copies of the tree share it.
CCACHE ?= $(shell command -v ccache)
export OBJCACHE ?= $(if $(CCACHE),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1

.PHONY: all lint elab test model synth synth-sync pnr eqcheck coverage mutants formal ccache-stats clean

all: lint elab test

# Verilator -Wall and slang on every shipped build, one job each, so that make -j runs
# them side by side, and on the sync unit and the reduction lanes alone
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
ELAB_BUILDS := $(addprefix elab-,$(BUILDS))

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_BUILDS)

lint: $(LINT_VERILATOR) $(LINT_SLANG) lint-sync lint-lanes
	@echo "lint passed"

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint $*: verilator"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f rtl/$*.f

$(LINT_SLANG): lint-slang-%:
	@echo "lint $*: slang"
	@$(SLANG) -q --top $(TOP) -f rtl/$*.f

# elaboration check for latches, loops, undriven and multiply driven nets
elab: $(ELAB_BUILDS) elab-sync elab-lanes
	@echo "elab passed"

$(ELAB_BUILDS): elab-%:
	@echo "elab $*"
	@$(SYNTH_LINT) --top $(TOP) -f rtl/$*.f

# unit and top-level tests; the summary line closes the run
test:
	@bash dv/run_tests.sh

# planted one-line faults of the units whose own tests pass
mutants:
	@bash dv/mutants/run.sh

include dv/common_tests/common_tests.mk
include dv/unit/dir/dir_tests.mk
include dv/unit/ingress/ingress_tests.mk
include dv/unit/hazard/hazard_tests.mk
include dv/unit/amo_alu/amo_alu_tests.mk
include dv/unit/amo_lanes/amo_lanes_tests.mk
include dv/unit/sync/sync_tests.mk
include dv/tb/tb.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include model/model.mk
include syn/synth.mk
include tools/synth_sync.mk
include tools/synth_lanes.mk
include tools/synth_hazard.mk
include tools/layout.mk
include tools/netlist_sim.mk

# hits and misses of the compiler cache
ccache-stats:
	@if [ -n "$(CCACHE)" ]; then $(CCACHE) --print-stats | awk -F'\t' \
	  '/^(direct|preprocessed)_cache_hit\t/ { hits += $$2 } /^cache_miss\t/ { misses = $$2 } \
	  END { print "compiler cache: " hits " hits, " misses " misses" }'; \
	else echo "compiler cache: none"; fi

clean:
	rm -rf $(BUILD_DIR)
