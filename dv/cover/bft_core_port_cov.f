dv/cover/bft_cover_pkg.sv
dv/cover/bft_core_port_cov.sv
