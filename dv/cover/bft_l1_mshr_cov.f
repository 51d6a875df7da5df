dv/cover/bft_cover_pkg.sv
dv/cover/bft_l1_mshr_cov.sv
