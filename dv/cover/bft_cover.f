dv/cover/bft_cover_pkg.sv
dv/cover/bft_core_port_cov.sv
dv/cover/bft_cru_cov.sv
dv/cover/bft_l1_mshr_cov.sv
dv/cover/bft_l1_pipe_cov.sv
dv/cover/bft_store_buffer_cov.sv
dv/cover/bft_l2_mshr_cov.sv
dv/cover/bft_l2_cov.sv
dv/cover/bft_apb_regs_cov.sv
dv/cover/bft_top_cov.sv
