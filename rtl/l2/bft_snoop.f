rtl/l2/bft_snoop_rsp.sv
rtl/l2/bft_snoop.sv
