# Layout of the layout build: gatesyn, then the OpenROAD flow on laypnr, and
# eqcheck of the netlist against the RTL. Needs FLOW_HOME.

LAYOUT_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
LAYOUT_ROOT := $(abspath $(dir $(LAYOUT_MK))/..)

ifndef SYNTH_SCRIPT
include $(LAYOUT_ROOT)/tools/tools.mk
endif

LAYOUT_OUT ?= $(LAYOUT_ROOT)/build/pnr
LAYOUT_SYNTH := $(LAYOUT_OUT)/synth
LAYOUT_FLOW := $(LAYOUT_OUT)/flow
LAYOUT_EQ_NAME ?= eq
LAYOUT_EQ := $(LAYOUT_OUT)/$(LAYOUT_EQ_NAME)
LAYOUT_TOP := lhn_top
LAYOUT_FILE_LIST := rtl/lhn_layout.f
LAYOUT_SDC := $(LAYOUT_ROOT)/syn/lhn_layout.sdc
LAYOUT_CONFIG := $(LAYOUT_ROOT)/syn/config.mk
LAYOUT_SYNTH_THREADS ?= 3
NUM_CORES ?= 4
EQCHECK_THREADS ?= 3
EQCHECK_WALL ?= 7200

LAYOUT_NETLIST := $(LAYOUT_SYNTH)/$(LAYOUT_TOP).v
LAYOUT_SOURCES := $(shell find $(LAYOUT_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# ASAP7 libraries at the slow corner, cells first, as synth.tcl reads them
LAYOUT_PLATFORM = $(FLOW_HOME)/platforms/asap7
LAYOUT_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 \
  fakeram7_64x21 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
LAYOUT_LIBS = $(addprefix $(LAYOUT_PLATFORM)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $(addsuffix .lib,$(LAYOUT_MACROS)))

.PHONY: pnr eqcheck layout-env

layout-env:
	@test -n "$$FLOW_HOME" && test -f "$$FLOW_HOME/Makefile" || { echo "layout: FLOW_HOME is not set"; exit 1; }
	@for tool in $(firstword $(SYNTH)) $(PNR) $(EQCHECK); do \
	  command -v $$tool > /dev/null || { echo "layout: $$tool not found"; exit 1; }; \
	done

# gatesyn with registers kept in the RTL's polarity and the stages for eqcheck
$(LAYOUT_NETLIST): $(LAYOUT_SOURCES) $(LAYOUT_SDC) $(LAYOUT_ROOT)/tools/synth.tcl | layout-env
	@rm -rf $(LAYOUT_SYNTH)
	@mkdir -p $(LAYOUT_SYNTH)
	@echo "pnr: synthesis, log in $(LAYOUT_SYNTH)/synth.log"
	@start=$$(date +%s); \
	cd $(LAYOUT_ROOT) && $(SYNTH_SCRIPT) $(LAYOUT_TOP) $(LAYOUT_FILE_LIST) $(LAYOUT_SDC) \
	  $(LAYOUT_SYNTH) $(LAYOUT_SYNTH_THREADS) $(LAYOUT_SYNTH)/stages > $(LAYOUT_SYNTH)/synth.log 2>&1; \
	status=$$?; echo "pnr: synthesis $$(( $$(date +%s) - start )) s"; \
	if test $$status -ne 0; then tail -n 20 $(LAYOUT_SYNTH)/synth.log; rm -f $@; echo "pnr: synthesis FAILED"; exit 1; fi
	@grep -v '^path ' $(LAYOUT_SYNTH)/summary.txt

# The flow runs from scratch into build/pnr/flow with laypnr as OpenROAD. Its
# hook after the synth step bars new ports on kept modules.
pnr: $(LAYOUT_NETLIST) | layout-env
	@rm -rf $(LAYOUT_FLOW)
	@mkdir -p $(LAYOUT_FLOW)
	@echo "pnr: flow on $(NUM_CORES) cores, log in $(LAYOUT_FLOW)/flow.log"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(LAYOUT_FLOW) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(LAYOUT_CONFIG) WORK_HOME=$(LAYOUT_FLOW) \
	  SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) OPENROAD_EXE=$$(command -v $(PNR)) \
	  POST_SYNTH_TCL=$(LAYOUT_ROOT)/tools/keep_module_ports.tcl \
	  NUM_CORES=$(NUM_CORES) finish > $(LAYOUT_FLOW)/flow.log 2>&1; \
	status=$$?; echo "pnr: flow $$(( $$(date +%s) - start )) s"; \
	if test $$status -ne 0; then tail -n 30 $(LAYOUT_FLOW)/flow.log; echo "pnr: flow FAILED"; exit 1; fi
	@python3 $(LAYOUT_ROOT)/syn/layout_summary.py $(LAYOUT_FLOW) > $(LAYOUT_FLOW)/summary.txt; \
	status=$$?; cat $(LAYOUT_FLOW)/summary.txt; \
	if test $$status -ne 0; then echo "pnr: FAILED"; exit 1; fi

# eqcheck of the synthesized netlist against gatesyn's reference of the RTL,
# with the macros as library cells compared at their pins. eqcheck runs in
# build/pnr, as it takes no inputs from its working folder.
LAYOUT_EQ_CANDIDATE ?= synth/$(LAYOUT_TOP).v
LAYOUT_EQ_HINTS ?= synth/stages
LAYOUT_ROUTED := $(LAYOUT_FLOW)/results/asap7/lhn_layout/base/6_final.v

# eqcheck finds no partner in the RTL for the synchronizer's output flop, which
# drives every clear, and then gives no answer under its control rule. The
# synchronizer keeps its module through synthesis and layout, so we prove two
# jobs instead, and both must exit 0. In the block job the synchronizer is a
# box on both sides, whose output is a free reset input. gatesyn ref writes the
# netlist side too, flat with the cells as they stand and the module boxed.
# The sync job reads the netlist as it is, with the module as its top. The
# stages of the synthesis hold the synchronizer flat, so eqcheck reads none of
# them for the block and searches without hints, and the synchronizer needs
# none.
LAYOUT_SYNC_MODULE := lhn_reset_sync

# Kinds of findings that only list names. Any other kind on the netlist side
# (x, undriven, latch, a warning) stops the check.
LAYOUT_NAME_FINDINGS := wire|memory|module|file|box

.PHONY: eqcheck-routed

# Job file: $(1) job folder below build/pnr, $(2) top, $(3) netlist, $(4) hints
define LAYOUT_EQ_JOB
	@{ echo "input_paths:"; \
	  echo "  - ['$(1)/ref.v', '$(1)/ref.v.boxes']"; \
	  echo "  - ['$(3)', '$(1)/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files:"; \
	  for lib in $(LAYOUT_LIBS); do echo "  - '$$lib'"; done; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  $(if $(4),echo "hints: ['$(4)']";) \
	  echo "threads: $(EQCHECK_THREADS)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL)"; \
	  echo "report_json: $(1)/report.json"; \
	  echo "log_file: $(1)/eqcheck.log"; \
	} > $(LAYOUT_OUT)/$(1)/job.yaml
endef

# One job, with its time and exit code: $(1) job folder below build/pnr
define LAYOUT_EQ_RUN
	@echo "eqcheck: $(1), log in $(LAYOUT_OUT)/$(1)/eqcheck.log"
	@start=$$(date +%s); \
	cd $(LAYOUT_OUT) && $(EQCHECK) --config $(1)/job.yaml > $(1)/eqcheck.out 2>&1; \
	status=$$?; echo "eqcheck: $(1) $$(( $$(date +%s) - start )) s, exit $$status"; \
	grep -h 'Verdict' $(1)/eqcheck.out | sed 's/^.*Verdict/  Verdict/' | cut -c1-400; \
	echo $$status > $(1)/exit_code
endef

eqcheck: $(LAYOUT_NETLIST) | layout-env
	@rm -rf $(LAYOUT_EQ)
	@mkdir -p $(LAYOUT_EQ)/block $(LAYOUT_EQ)/sync
	@test -f $(LAYOUT_OUT)/$(LAYOUT_EQ_CANDIDATE) || { echo "eqcheck: no netlist $(LAYOUT_EQ_CANDIDATE)"; exit 1; }
	@echo "eqcheck: references of the RTL and the netlist, logs in $(LAYOUT_EQ)"
	@cd $(LAYOUT_ROOT) && $(firstword $(SYNTH)) ref --top $(LAYOUT_TOP) $(addprefix --lib ,$(LAYOUT_LIBS)) \
	  --blackbox $(LAYOUT_SYNC_MODULE) -D LHN_RAM_MACROS --threads $(EQCHECK_THREADS) \
	  -o $(LAYOUT_EQ)/block/ref.v --findings $(LAYOUT_EQ)/block/findings.txt \
	  -f $(LAYOUT_FILE_LIST) > $(LAYOUT_EQ)/block/ref.log 2>&1 \
	  || { tail -n 20 $(LAYOUT_EQ)/block/ref.log; echo "eqcheck: reference FAILED"; exit 1; }
	@cd $(LAYOUT_ROOT) && $(firstword $(SYNTH)) ref --top $(LAYOUT_SYNC_MODULE) $(addprefix --lib ,$(LAYOUT_LIBS)) \
	  -D LHN_RAM_MACROS -o $(LAYOUT_EQ)/sync/ref.v --findings $(LAYOUT_EQ)/sync/findings.txt \
	  -f $(LAYOUT_FILE_LIST) > $(LAYOUT_EQ)/sync/ref.log 2>&1 \
	  || { tail -n 20 $(LAYOUT_EQ)/sync/ref.log; echo "eqcheck: reference FAILED"; exit 1; }
	@cd $(LAYOUT_OUT) && $(firstword $(SYNTH)) ref --top $(LAYOUT_TOP) $(addprefix --lib ,$(LAYOUT_LIBS)) \
	  --blackbox $(LAYOUT_SYNC_MODULE) --threads $(EQCHECK_THREADS) \
	  -o $(LAYOUT_EQ)/block/net.v --findings $(LAYOUT_EQ)/block/net_findings.txt \
	  $(LAYOUT_EQ_CANDIDATE) > $(LAYOUT_EQ)/block/net.log 2>&1 \
	  || { tail -n 20 $(LAYOUT_EQ)/block/net.log; echo "eqcheck: the netlist with $(LAYOUT_SYNC_MODULE) boxed FAILED"; exit 1; }
	@if grep -Ev '^($(LAYOUT_NAME_FINDINGS)) ' $(LAYOUT_EQ)/block/net_findings.txt | grep .; \
	then echo "eqcheck: findings on the netlist $(LAYOUT_EQ_CANDIDATE), FAILED"; exit 1; fi
	@grep -qx 'box $(LAYOUT_SYNC_MODULE)' $(LAYOUT_EQ)/block/net_findings.txt \
	  || { echo "eqcheck: no module $(LAYOUT_SYNC_MODULE) in $(LAYOUT_EQ_CANDIDATE), FAILED"; exit 1; }
	$(call LAYOUT_EQ_JOB,$(LAYOUT_EQ_NAME)/block,$(LAYOUT_TOP),$(LAYOUT_EQ_NAME)/block/net.v,$(LAYOUT_EQ_HINTS))
	$(call LAYOUT_EQ_JOB,$(LAYOUT_EQ_NAME)/sync,$(LAYOUT_SYNC_MODULE),$(LAYOUT_EQ_CANDIDATE),)
	$(call LAYOUT_EQ_RUN,$(LAYOUT_EQ_NAME)/block)
	$(call LAYOUT_EQ_RUN,$(LAYOUT_EQ_NAME)/sync)
	@if test "$$(cat $(LAYOUT_EQ)/block/exit_code)" = 0 && test "$$(cat $(LAYOUT_EQ)/sync/exit_code)" = 0; \
	then echo "eqcheck: $(LAYOUT_EQ_CANDIDATE) passed"; else echo "eqcheck: $(LAYOUT_EQ_CANDIDATE) FAILED"; exit 1; fi

# The routed netlist of the last make pnr, with the same references and hints
eqcheck-routed: | layout-env
	@test -f $(LAYOUT_ROUTED) || { echo "eqcheck: no routed netlist, run make pnr first"; exit 1; }
	@rm -rf $(LAYOUT_OUT)/routed
	@mkdir -p $(LAYOUT_OUT)/routed
	@cp $(LAYOUT_ROUTED) $(LAYOUT_OUT)/routed/$(LAYOUT_TOP).v
	@$(MAKE) --no-print-directory eqcheck LAYOUT_EQ_CANDIDATE=routed/$(LAYOUT_TOP).v LAYOUT_EQ_NAME=eq_routed
