-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l1/bft_l1_mshr.f
-f rtl/l1/bft_l1_mshr_chk.f
-f dv/cover/bft_l1_mshr_cov.f
dv/unit/l1_mshr/tb_l1_mshr.sv
