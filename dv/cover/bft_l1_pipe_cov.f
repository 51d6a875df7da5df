dv/cover/bft_cover_pkg.sv
dv/cover/bft_l1_pipe_cov.sv
