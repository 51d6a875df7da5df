# =============================================================================
# config.mk : layout build of bft_top on ASAP7
# =============================================================================

PROJECT_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export DESIGN_NAME         = bft_top
export DESIGN_NICKNAME     = bft_top
export PLATFORM            = asap7

# The synthesized netlist comes from make pnr, which passes its path
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/synth/bft_top.v
export SDC_FILE            = $(PROJECT_DIR)/syn/bft_top.sdc

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------

RAM_MACROS     = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
                 fakeram7_256x32 fakeram_256x64 fakeram_256x128
REGFILE_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACROS         = $(RAM_MACROS) $(REGFILE_MACROS)

# The platform's register-file abstracts leave the first and last 0.1 um of
# M4 unobstructed, and their M4 supply pins reach into that strip (from
# x = 0.048 um on the 128x64) beside the signal pins. The router then placed
# via enclosures and patches there, against the supply pin ends, and left
# most of its violations at those pin edges. make pnr writes copies with the
# M4 obstruction over the whole outline, as the fakeram7 abstracts have it.
REGFILE_LEF_DIR = $(WORK_HOME)/abstracts
REGFILE_LEFS    = $(foreach macro,$(REGFILE_MACROS),$(REGFILE_LEF_DIR)/$(macro).lef)

ifneq ($(words $(wildcard $(REGFILE_LEFS))),$(words $(REGFILE_LEFS)))
  $(error register-file abstracts missing in $(REGFILE_LEF_DIR), written by make pnr)
endif

export ADDITIONAL_LEFS     = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(REGFILE_LEFS)
export ADDITIONAL_LIBS     = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*

# The RAM wrappers size their macro choice with this halo
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER              = WC
export TIMING_CORNERS      = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Each corner gets a timing mode and a scene of its own, so that the port
# clock takes the latency of that corner's tree. CORNERS stays unset, because
# the scenes that define_corners makes cannot be taken out of one mode. The
# libraries of both corners are read into the one default scene instead, and
# the flow sources corner_modes.tcl in place of the platform's setRC.tcl at
# every step, right after the constraints are read.
override export LIB_FILES  = $(WC_NLDM_LIB_FILES) $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export LAYER_PARASITICS_FILE = $(PROJECT_DIR)/syn/pnr/corner_modes.tcl

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

# At 40 % the router left 1,573 violations at the macro pin edges, so the core
# is sized for 30 % and the cells are spread to half density.
export CORE_UTILIZATION    = 30
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.50

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/pnr/macro_pin_routing.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr/corner_report.tcl
