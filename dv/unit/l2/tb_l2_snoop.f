-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l2/bft_l2_pipe.f
-f rtl/l2/bft_snoop.f
-f rtl/l2/bft_l2_pipe_chk.f
-f rtl/l2/bft_snoop_chk.f
-f dv/cover/bft_l2_cov.f
dv/unit/l2/tb_l2_snoop.sv
