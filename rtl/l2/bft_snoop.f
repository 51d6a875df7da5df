rtl/l2/bft_snoop_entry.sv
rtl/l2/bft_snoop_look.sv
rtl/l2/bft_snoop_decide.sv
rtl/l2/bft_snoop_slot.sv
rtl/l2/bft_snoop_rsp.sv
rtl/l2/bft_snoop.sv
