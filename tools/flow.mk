# =============================================================================
# flow.mk : commands of the simulator and the synthesis tool
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

SIM_TOOL := poppy

# Test runner templates: {file_list}, {top}, {seed} and {module} are filled in per run
export BFT_SIM_RUN         := poppy sim -f {file_list} --top {top} --seed {seed}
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
# Presence check
# -----------------------------------------------------------------------------

FLOW_TOOLS := $(SIM_TOOL) $(SYN_TOOL)
