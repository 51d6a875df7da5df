rtl/l2/bft_l2_mshr_pkg.sv
rtl/l2/bft_l2_mshr_wb.sv
rtl/l2/bft_l2_mshr_msg.sv
rtl/l2/bft_l2_mshr_dat.sv
rtl/l2/bft_l2_mshr.sv
