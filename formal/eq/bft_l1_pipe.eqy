# =============================================================================
# bft_l1_pipe.eqy : L1 pipeline split against the unit before it
# =============================================================================

# Buffers between aliases would part a moved port from the top-level net it
# drives, and both names are paired with the same gold net
[options]
insbuf off

[gold]
tcl formal/eq/read_unit.tcl build/eq-split/old bft_l1_pipe -G L1Sets=32

[gate]
tcl formal/eq/read_unit.tcl . bft_l1_pipe -G L1Sets=32

# Names kept at the top first, then names moved into the load pipelines and
# the bank ports. Each gold name takes its first match only.
[match bft_l1_pipe]
final-gold-match *
final-gold-match /(.*)/ u_load.\1
final-gold-match /(.*)/ u_bank_ports.\1

# Each bit of the line state arrays gets its own partition by default, and
# every one of them holds the whole fill, drain and probe logic. Grouped, the
# shared logic is read once.
[collect bft_l1_pipe]
group u_state.state_q
group u_state.read_set_q
group u_state.write_set_q
group u_state.act_select
group u_state.plru_q
group u_state.leaving_q

[strategy pdr]
use sby
engine abc pdr
