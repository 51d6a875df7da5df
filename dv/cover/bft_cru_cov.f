dv/cover/bft_cover_pkg.sv
dv/cover/bft_cru_cov.sv
