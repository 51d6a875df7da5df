dv/cover/bft_cover_pkg.sv
dv/cover/bft_apb_regs_cov.sv
