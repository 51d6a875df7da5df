# =============================================================================
# bft_l2_pipe.eqy : L2 pipeline split against the unit before it
# =============================================================================

# Buffers between aliases would part a moved port from the top-level net it
# drives, and both names are paired with the same gold net
[options]
insbuf off

[gold]
tcl formal/eq/read_unit.tcl build/eq-split/old bft_l2_pipe -G L1Sets=32 -G L2Sets=128

[gate]
tcl formal/eq/read_unit.tcl . bft_l2_pipe -G L1Sets=32 -G L2Sets=128

# Names kept at the top first, then names moved into the lookup, which also
# holds the tag RAM macros, and into P0 arbitration. Each gold name takes its
# first match only. The lookup and the arbitration each decode their own copy
# of p2_snoop. The gold net is left unpaired, because paired with one copy it
# would be a free input beside the other.
[match bft_l2_pipe]
gold-nomatch p2_snoop
final-gold-match *
final-gold-match /(.*)/ u_lookup.\1
final-gold-match /(.*)/ u_arb.\1

# Each word of the recent-use flops and of the P1 and P2 set registers gets
# its own partition by default, each with the same lookup logic. Grouped, the
# shared logic is read once. Gold names apply here.
[collect bft_l2_pipe]
group u_recent_ram.gen_flops.mem_q
group fwd_tag_data_q
group p2_entries_q

# With X propagation, pdr did not finish the tag write data or the recent-use
# flops in 2 minutes. Such a partition is proved by k-induction instead.
[strategy pdr]
use sby
engine abc pdr
timeout 120

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 2
