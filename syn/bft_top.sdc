# =============================================================================
# bft_top.sdc : core clock and port delays of bft_top
# =============================================================================

# Times in ps, capacitance in fF, as in the ASAP7 libraries

# -----------------------------------------------------------------------------
# Core clock
# -----------------------------------------------------------------------------

set core_period      2500
set core_uncertainty 50

create_clock -name core_clk -period $core_period [get_ports clk_i]

# The neighbours take core_clk from the same chip tree, so their registers see
# the edge about as late as the registers of this block. Their edge is a
# virtual clock of the same period, and the router gives it the insertion
# delay of this block's own tree once that tree is built.
create_clock -name core_clk_ports -period $core_period

set_clock_uncertainty -setup $core_uncertainty [get_clocks {core_clk core_clk_ports}]
set_clock_uncertainty -hold  20                [get_clocks {core_clk core_clk_ports}]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# A fifth of the period is the neighbours'
set input_delay_max  500
set input_delay_min  100
set output_delay_max 500
set output_delay_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  -clock core_clk_ports -max $input_delay_max  $data_inputs
set_input_delay  -clock core_clk_ports -min $input_delay_min  $data_inputs
set_output_delay -clock core_clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk_ports -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------

set_max_fanout     20  [current_design]
set_max_transition 320 [current_design]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The reset tree is built during placement, so before it the reset net is one
# unbuffered wire to every register. Synthesis sets sdc_stage and leaves the
# asynchronous reset pins untimed. Every later step reads these constraints
# without it and times recovery and removal there.
if {[info exists ::sdc_stage] && $::sdc_stage eq "synthesis"} {
  set_false_path -to [all_registers -async_pins]
}
