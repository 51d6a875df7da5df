# Snoop handler with a one-line L1: no Ack or AckData hands line X away while
# its W bit is set in an active transaction, no AckData carries data marked
# speculative, no lookup of an ended transaction asks for a decision, and SNP
# is held only for a full table, four forwards in the slots, an entering
# eviction, a lookup backlog, a forced update pass due, an L1 fill waiting
# for the tag copy or a waiting lookup pick passed by a due one.
# Bounded: 18 cycles from reset.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bft_snoop_formal bft_pkg.sv bft_l2_pkg.sv bft_fp_arb.sv bft_rr_arb.sv bft_snoop_entry.sv bft_snoop_look.sv bft_snoop_decide.sv bft_snoop_slot.sv bft_snoop_rsp.sv bft_snoop.sv bft_snoop_formal.sv
prep -top bft_snoop_formal
memory_map
opt -fast

[files]
rtl/pkg/bft_pkg.sv
rtl/pkg/bft_l2_pkg.sv
rtl/lib/bft_fp_arb.sv
rtl/lib/bft_rr_arb.sv
rtl/l2/bft_snoop_entry.sv
rtl/l2/bft_snoop_look.sv
rtl/l2/bft_snoop_decide.sv
rtl/l2/bft_snoop_slot.sv
rtl/l2/bft_snoop_rsp.sv
rtl/l2/bft_snoop.sv
formal/snoop/bft_snoop_formal.sv
