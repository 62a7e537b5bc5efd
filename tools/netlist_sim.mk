# Four-state simulation of the layout build's netlists with poppy sim: reset from X and
# one top-level test (dv/netlist). Needs FLOW_HOME for the cell models.

NETLIST_SIM_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
NETLIST_SIM_ROOT := $(abspath $(dir $(NETLIST_SIM_MK))/..)

ifndef SIM
include $(NETLIST_SIM_ROOT)/tools/tools.mk
endif
ifndef LAYOUT_NETLIST
include $(NETLIST_SIM_ROOT)/tools/layout.mk
endif

# Gate models run without their specify blocks, so the simulation is zero delay and
# their timing checks stay quiet. No option sets a start value, so every flop and RAM
# word starts at x.
NETLIST_SIM_CMD ?= $(SIM)
NETLIST_SIM_GATES := -nospecify
NETLIST_SIM_WALL ?= 1800
NETLIST_SIM_OUT ?= $(NETLIST_SIM_ROOT)/build/netlist
NETLIST_SIM_PARTS := reset traffic
NETLIST_SIM_ROUTED ?= $(LAYOUT_ROUTED)

NETLIST_SIM_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_SIM_CELLS = $(sort $(wildcard $(NETLIST_SIM_CELL_DIR)/*RVT*.v)) \
  $(NETLIST_SIM_CELL_DIR)/empty.v
NETLIST_SIM_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
NETLIST_SIM_MACRO_LIST := $(NETLIST_SIM_ROOT)/dv/macros/macros.f
NETLIST_SIM_MACROS := $(addprefix $(NETLIST_SIM_ROOT)/dv/macros/, \
  $(shell cat $(NETLIST_SIM_MACRO_LIST) 2>/dev/null))
NETLIST_SIM_TB := -F $(NETLIST_SIM_ROOT)/dv/netlist/netlist_tb.f --top lhn_netlist_tb
NETLIST_SIM_RTL := +define+LHN_RAM_MACROS -f rtl/lhn_layout.f

.PHONY: netlist-sim netlist-sim-routed netlist-sim-rtl netlist-sim-models

# Every model the netlists need, and none with an initial block
netlist-sim-models:
	@test -n "$$FLOW_HOME" || { echo "netlist-sim: FLOW_HOME is not set, FAILED"; exit 1; }
	@command -v $(firstword $(NETLIST_SIM_CMD)) > /dev/null || \
	  { echo "netlist-sim: $(firstword $(NETLIST_SIM_CMD)) not found, FAILED"; exit 1; }
	@for group in $(NETLIST_SIM_CELL_GROUPS); do \
	  ls $(NETLIST_SIM_CELL_DIR)/asap7sc7p5t_$${group}_RVT_*.v > /dev/null 2>&1 || \
	    { echo "netlist-sim: no $$group RVT cell model in $(NETLIST_SIM_CELL_DIR), FAILED"; exit 1; }; \
	done
	@test -f $(NETLIST_SIM_CELL_DIR)/empty.v || \
	  { echo "netlist-sim: no empty.v in $(NETLIST_SIM_CELL_DIR), FAILED"; exit 1; }
	@test -n "$(NETLIST_SIM_MACROS)" || \
	  { echo "netlist-sim: no macro models listed in $(NETLIST_SIM_MACRO_LIST), FAILED"; exit 1; }
	@for model in $(NETLIST_SIM_MACROS); do \
	  test -f $$model || { echo "netlist-sim: macro model $$model missing, FAILED"; exit 1; }; \
	done
	@if grep -lw initial $(NETLIST_SIM_CELLS) $(NETLIST_SIM_MACROS); then \
	  echo "netlist-sim: the models above hold an initial block, FAILED"; exit 1; fi

# Both parts on one design: $(1) name, $(2) design sources. Each part passes on exit
# 0 with its PASS line, and the target fails after both have run if either failed.
define NETLIST_SIM_RUN
	@rm -rf $(NETLIST_SIM_OUT)/$(1)
	@mkdir -p $(NETLIST_SIM_OUT)/$(1)
	@failed=0; \
	for part in $(NETLIST_SIM_PARTS); do \
	  log=$(NETLIST_SIM_OUT)/$(1)/$$part.log; \
	  start=$$(date +%s); \
	  cd $(NETLIST_SIM_ROOT) && timeout $(NETLIST_SIM_WALL) $(NETLIST_SIM_CMD) $(2) $(NETLIST_SIM_TB) \
	    +part=$$part > $$log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if test $$status -eq 0 && grep -q "^netlist-sim $$part: PASS" $$log; then \
	    echo "netlist-sim: $(1) $$part PASS in $$seconds s, $$(grep "^netlist-sim $$part:" $$log)"; \
	  else \
	    failed=1; \
	    if test $$status -eq 124; then echo "netlist-sim: $(1) $$part timed out after $(NETLIST_SIM_WALL) s"; fi; \
	    grep -m 20 -E 'ERROR|error' $$log; tail -n 3 $$log; \
	    echo "netlist-sim: $(1) $$part FAILED in $$seconds s (exit $$status), log in $$log"; \
	  fi; \
	done; \
	test $$failed -eq 0
endef

netlist-sim: $(LAYOUT_NETLIST) netlist-sim-models
	@test -f $(LAYOUT_NETLIST) || { echo "netlist-sim: no netlist $(LAYOUT_NETLIST), FAILED"; exit 1; }
	@if grep -qw initial $(LAYOUT_NETLIST); then \
	  echo "netlist-sim: the netlist holds an initial block, FAILED"; exit 1; fi
	$(call NETLIST_SIM_RUN,synth,$(NETLIST_SIM_GATES) $(LAYOUT_NETLIST) $(NETLIST_SIM_CELLS) -F $(NETLIST_SIM_MACRO_LIST))

# The routed netlist of the last make pnr, copied so that a new layout run cannot
# change it under the simulation
netlist-sim-routed: netlist-sim-models
	@test -f $(NETLIST_SIM_ROUTED) || \
	  { echo "netlist-sim: no routed netlist $(NETLIST_SIM_ROUTED), run make pnr first, FAILED"; exit 1; }
	@mkdir -p $(NETLIST_SIM_OUT)
	@cp $(NETLIST_SIM_ROUTED) $(NETLIST_SIM_OUT)/routed_lhn_top.v
	@if grep -qw initial $(NETLIST_SIM_OUT)/routed_lhn_top.v; then \
	  echo "netlist-sim: the routed netlist holds an initial block, FAILED"; exit 1; fi
	$(call NETLIST_SIM_RUN,routed,$(NETLIST_SIM_GATES) $(NETLIST_SIM_OUT)/routed_lhn_top.v $(NETLIST_SIM_CELLS) -F $(NETLIST_SIM_MACRO_LIST))

# The layout build's RTL with the macros, to check the bench itself
netlist-sim-rtl: netlist-sim-models
	$(call NETLIST_SIM_RUN,rtl,$(NETLIST_SIM_RTL) -F $(NETLIST_SIM_MACRO_LIST))
