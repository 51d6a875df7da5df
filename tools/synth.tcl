# =============================================================================
# synth.tcl : gatesyn synthesis of bft_top for ASAP7
# =============================================================================

# gatesyn tools/synth.tcl L1SETS L2SETS OUT_DIR SDC_FILE THREADS [STAGES_DIR]
lassign $argv l1_sets l2_sets out_dir sdc_file threads stages_dir

# -----------------------------------------------------------------------------
# Platform
# -----------------------------------------------------------------------------

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM
set lef_dir  $platform/lef

# Slow corner (SS, 0.63 V, 100 C), RVT; the first file sets the units (ps, fF)
set cell_libs [list \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Every macro the RAM wrappers can choose
set macros [list \
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
  fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46]

foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# The platform's own list of barred cells
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $lef_dir/$macro.lef
}
flow_source $platform/setRC.tcl

set_thread_count $threads

# Buffer trees before register and macro pins are built here, so the reports
# time buffered nets. The logic is sized for nine tenths of the period because
# the layout estimate that sizes it is more hopeful than the timing report.
set_layout_estimate -figures {hand_over 0 pin_trees 4 aim 0.9}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# File lists hold one source or one nested "-f LIST" per line
proc list_sources {file_list} {
  set sources {}
  set channel [open $file_list r]
  foreach line [split [read $channel] "\n"] {
    set words [regexp -all -inline {\S+} [lindex [split $line "#"] 0]]
    if {[llength $words] == 0} {
      continue
    } elseif {[lindex $words 0] eq "-f"} {
      lappend sources {*}[list_sources [lindex $words 1]]
    } else {
      lappend sources {*}$words
    }
  }
  close $channel
  return $sources
}

# Units stay apart so that the area report names them
set_keep_hierarchy -across {
  bft_core_port bft_cru bft_abort_commit bft_backoff bft_store_buffer
  bft_l1_pipe bft_l1_mshr bft_l2_pipe bft_l2_mshr bft_snoop bft_apb_regs}

# A netlist that eqcheck proves after two reset cycles keeps every register
# whose power-up value can outlast them. Otherwise one that only ever loads a
# constant is folded into it and differs from the RTL before its first load.
set design_rules {-same_polarity}
if {$stages_dir ne ""} {
  lappend design_rules -keep_power_up 2
}
set_design_rules {*}$design_rules

read_rtl -top bft_top \
  -define BFT_ASAP7_MACROS \
  -parameter L1Sets=$l1_sets \
  -parameter L2Sets=$l2_sets \
  -ignore_assertions \
  {*}[list_sources rtl/bft_top.f] \
  {*}[list_sources rtl/lib/macros/bft_macros.f]

# The reset pins stay untimed in synthesis only, before a reset tree exists
set sdc_stage synthesis
read_sdc $sdc_file

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------

# The stages guide eqcheck from the RTL to this netlist
if {$stages_dir ne ""} {
  synthesize -effort medium -stages $stages_dir
} else {
  synthesize -effort medium
}

write_netlist $out_dir/bft_top.v

set summary [open $out_dir/summary.rpt w]
puts $summary "worst_slack [format %.1f [worst_slack -max]]"
puts $summary "total_negative_slack [format %.1f [total_negative_slack -max]]"
puts $summary "clock_period [get_property [get_clocks core_clk] period]"
close $summary

report_results                                        > $out_dir/results.rpt
report_checks -path_count 10 -digits 1                > $out_dir/paths.rpt
report_checks -path_count 20000 -format end -digits 1 > $out_dir/ends.rpt
report_cell_usage                                     > $out_dir/cells.rpt
report_estimate -path_count 4                         > $out_dir/estimate.rpt
