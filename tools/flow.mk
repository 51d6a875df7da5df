# =============================================================================
# flow.mk : commands of the flow tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

SIM_TOOL := poppy

# Threads of each simulator run, for its build and its run. Empty leaves the
# choice to the simulator.
SIM_THREADS ?=
SIM_THREAD_ARGS = $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS))

# Test runner templates: {file_list}, {top}, {seed} and {module} are filled in per run
export BFT_SIM_RUN         := poppy sim -f {file_list} --top {top} --seed {seed} $(SIM_THREAD_ARGS)
export BFT_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# -----------------------------------------------------------------------------
# Synthesis read of the whole design (make elab)
# -----------------------------------------------------------------------------

SYN_TOOL := gatesyn

# $(1): parameter overrides as -G NAME=VALUE
ELAB_CMD = gatesyn lint --top bft_top --rules chip --no-latches $(1) -f rtl/bft_top.f

# -----------------------------------------------------------------------------
# Synthesis and timing for ASAP7 (make synth)
# -----------------------------------------------------------------------------

SYNTH_THREADS ?= 2

# $(1): L1 sets, $(2): L2 sets, $(3): report folder
SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(2) $(3) syn/bft_top.sdc $(SYNTH_THREADS)

# -----------------------------------------------------------------------------
# Gate-level simulation of the layout netlist (make gls, make gls-x)
# -----------------------------------------------------------------------------

# No initial-value option is given, so every register and net starts unknown.
# The specify blocks of the cell models are left out, since the netlist is
# simulated without delays.
# $(1): sources and file lists, $(2): top, $(3): plusargs
GLS_CMD = poppy sim -nospecify --timescale 1ns/1ps $(1) --top $(2) --seed 1 $(3)

# -----------------------------------------------------------------------------
# Equivalence of one unit with an earlier revision (make eq-unit)
# -----------------------------------------------------------------------------

EQ_TOOL := eqcheck

# $(1): unit, $(2): base revision, $(3): work folder, $(4): source words
EQ_UNIT_CMD = tools/eq_unit.sh $(1) $(2) $(3) $(4)

# -----------------------------------------------------------------------------
# Equivalence of the routed layout build with its RTL (make eq-pnr)
# -----------------------------------------------------------------------------

EQ_THREADS ?= 4

# $(1): work folder, $(2): routed netlist, $(3): stages folder, $(4): source words
EQ_PNR_CMD = tools/eq_pnr.sh $(1) $(2) $(3) $(EQ_THREADS) $(4)

# -----------------------------------------------------------------------------
# Place and route of the layout build (make pnr)
# -----------------------------------------------------------------------------

PNR_TOOL  := laypnr
PNR_CORES ?= 4

# $(1): L1 sets, $(2): L2 sets, $(3): report folder, $(4): stages folder
PNR_SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(2) $(3) syn/bft_top.sdc $(PNR_CORES) $(4)

# The macro placer of laypnr lets the halos of neighbouring macros overlap, so
# two macros stood 2.4 um apart and the router left 870 violations at the
# pins of one facing the other. -use_full_halo keeps the whole halo on every
# side, as stock OpenROAD does. The flow's make expands the halo and density
# of syn/pnr/config.mk in these words, so they are quoted as they stand.
PNR_MACRO_ARGS = -halo_width $$(word 1,$$(MACRO_PLACE_HALO)) \
  -halo_height $$(word 2,$$(MACRO_PLACE_HALO)) -target_util $$(PLACE_DENSITY) -use_full_halo

# CTS_ARGS takes the place of the whole argument list of the flow's CTS step,
# so its defaults -sink_clustering_enable and -repair_clock_nets are passed
# again. laypnr does both whether asked or not. Unbounded, the clock tree of
# laypnr had 364 ps of skew on the final RTL and the hold repair inserted
# 62,415 buffers, so -max_skew bounds it at 100 ps.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 100

# The flow does not read PNR_ALIGN_VIRTUAL_CLOCKS of laypnr, so a hook after the
# floorplan gives core_clk_ports of syn/bft_top.sdc the latency of the tree.
PNR_PORT_CLOCK_TCL = $(CURDIR)/tools/align_ports.tcl

# The flow's router is laypnr. $(1): work folder, $(2): netlist, $(3): goals,
# $(4): further make words. MAKEFLAGS of this make must not reach the flow.
PNR_FLOW_CMD = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(abspath $(1)) \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
  RTLMP_ARGS='$(PNR_MACRO_ARGS)' CTS_ARGS='$(PNR_CTS_ARGS)' POST_FLOORPLAN_TCL=$(PNR_PORT_CLOCK_TCL) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) $(4) $(3)

# -----------------------------------------------------------------------------
# Presence check
# -----------------------------------------------------------------------------

FLOW_TOOLS := $(SIM_TOOL) $(SYN_TOOL) $(EQ_TOOL) $(PNR_TOOL)
