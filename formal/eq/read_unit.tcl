# =============================================================================
# read_unit.tcl : read one unit of a source tree for equivalence
# =============================================================================

# Arguments: source tree, top module, then -G overrides. File lists name
# their files from the tree root, so the read runs inside the tree.
set tree   [lindex $argv 0]
set top    [lindex $argv 1]
set params [lrange $argv 2 end]

set macros {
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64
  fakeram7_256x32 fakeram_256x64 fakeram_256x128
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
set boxes {}
foreach macro $macros {
  lappend boxes --blackboxed-module $macro
}

# Arrays stay registers, so each word keeps its own name
set back [pwd]
cd $tree
yosys read_slang --top $top -D BFT_ASAP7_MACROS --no-implicit-memories {*}$params \
  -f rtl/bft_top.f -f rtl/lib/macros/bft_macros.f {*}$boxes
cd $back

yosys hierarchy -check -top $top
yosys flatten
