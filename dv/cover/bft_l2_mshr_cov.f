dv/cover/bft_cover_pkg.sv
dv/cover/bft_l2_mshr_cov.sv
