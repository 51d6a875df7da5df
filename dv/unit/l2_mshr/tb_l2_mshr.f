-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l2/bft_l2_mshr.f
-f rtl/l2/bft_l2_mshr_chk.f
-f dv/cover/bft_l2_mshr_cov.f
dv/unit/l2_mshr/tb_l2_mshr.sv
