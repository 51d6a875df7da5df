rtl/l2/bft_snoop.sv
