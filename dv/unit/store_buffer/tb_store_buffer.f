-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l1/bft_store_buffer.f
-f rtl/l1/bft_store_buffer_chk.f
-f dv/cover/bft_store_buffer_cov.f
dv/unit/store_buffer/tb_store_buffer.sv
