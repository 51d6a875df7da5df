rtl/l1/bft_l1_mshr_chk.sv
