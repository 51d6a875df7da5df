rtl/l1/bft_l1_mshr_pkg.sv
rtl/l1/bft_l1_mshr_merge.sv
rtl/l1/bft_l1_mshr_req.sv
rtl/l1/bft_l1_mshr_load.sv
rtl/l1/bft_l1_mshr.sv
