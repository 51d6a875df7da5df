-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/tx/bft_cru.f
-f rtl/tx/bft_cru_chk.f
-f dv/cover/bft_cru_cov.f
dv/unit/cru/tb_cru.sv
