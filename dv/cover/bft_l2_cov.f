dv/cover/bft_cover_pkg.sv
dv/cover/bft_l2_cov.sv
