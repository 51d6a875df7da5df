# =============================================================================
# corner_modes.tcl : a timing mode for each corner
# =============================================================================

# The port clock core_clk_ports takes the latency of the clock tree. With both
# corners in one mode it gets one latency that spans them, so WC setup at the
# outputs was timed against the BC tree and BC hold against the WC tree. Each
# corner therefore gets a mode of its own, holding the constraints just read.
# The scenes of define_corners stay in a mode without constraints, which times
# nothing, and the corner names pass to the scenes made here.

set corner_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc -no_timestamp $corner_sdc

# Constraints off the scenes of define_corners
set_mode unconstrained

# Mode and scene of each corner
foreach corner $::env(CORNERS) {
  read_sdc -mode $corner $corner_sdc
  define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
}
set_mode [lindex $::env(CORNERS) 0]

# Wire values, once every scene exists
source $::env(PLATFORM_DIR)/setRC.tcl
