# =============================================================================
# corner_modes.tcl : a timing mode and scene for each corner
# =============================================================================

# The port clock core_clk_ports takes the latency of the clock tree. With both
# corners in one mode it gets one latency that spans them, so WC setup at the
# outputs was timed against the BC tree and BC hold against the WC tree. Each
# corner therefore gets a mode of its own, holding the constraints just read.
# The first mode and scene made here take the place of the defaults.

set corner_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc -no_timestamp $corner_sdc

foreach corner $::env(TIMING_CORNERS) {
  read_sdc -mode $corner $corner_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
set_mode [lindex $::env(TIMING_CORNERS) 0]

# Wire values, once every scene exists
source $::env(PLATFORM_DIR)/setRC.tcl

# The reports of every step name their scenes from CORNERS, which is set only
# now, after the libraries were read without corners
set ::env(CORNERS) $::env(TIMING_CORNERS)
