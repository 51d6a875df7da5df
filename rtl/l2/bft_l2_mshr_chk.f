rtl/l2/bft_l2_mshr_chk.sv
