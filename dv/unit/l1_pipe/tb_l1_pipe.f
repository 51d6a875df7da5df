-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l1/bft_l1_pipe.f
-f rtl/l1/bft_l1_pipe_chk.f
-f dv/cover/bft_l1_pipe_cov.f
dv/unit/l1_pipe/tb_l1_pipe.sv
