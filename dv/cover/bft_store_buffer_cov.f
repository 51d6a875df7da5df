dv/cover/bft_cover_pkg.sv
dv/cover/bft_store_buffer_cov.sv
