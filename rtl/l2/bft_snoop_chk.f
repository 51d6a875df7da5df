rtl/l2/bft_snoop_chk.sv
