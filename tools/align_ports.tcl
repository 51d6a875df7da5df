# =============================================================================
# align_ports.tcl : port clock of bft_top follows the clock tree
# =============================================================================

# Kept in the design database, so every later step of the flow keeps the
# latency of core_clk_ports in step with the tree.
align_virtual_clocks -follow
