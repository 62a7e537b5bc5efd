# Layout build (lhn36 at 256 sets and 16 trackers) on ASAP7 at 360 MHz

LHN_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = lhn_top
export DESIGN_NICKNAME = lhn_layout

# The netlist comes from synthesis of rtl/lhn_layout.f with RAM macros.
export SYNTH_NETLIST_FILES ?= $(LHN_SYN_DIR)/../build/pnr/synth/lhn_top.v
export SDC_FILE = $(LHN_SYN_DIR)/lhn_layout.sdc

# RAM macros of the RAM wrappers
LHN_MACROS = fakeram7_64x256 fakeram7_64x21 fakeregfile_32x46 \
  fakeram7_256x256 fakeram7_64x28 fakeram7_64x25 \
  fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LHN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LHN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout of their own in the platform.
export GDS_ALLOW_EMPTY = fake.*

# Setup and hold are both signed off at WC and at BC. The macro libraries
# exist at one corner only, so both corners share them.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY ?= 0.60

# Modules that synthesis kept (the reset synchronizer) stay modules up to the
# routed netlist, so that the equivalence check can take them as boxes.
export OPENROAD_HIERARCHICAL = 1

# Reset pins are timed from placement on.
export POST_FLOORPLAN_TCL = $(LHN_SYN_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(LHN_SYN_DIR)/final_checks.tcl
