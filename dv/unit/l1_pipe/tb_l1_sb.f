-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l1/bft_l1_pipe.f
-f rtl/l1/bft_l1_pipe_chk.f
-f rtl/l1/bft_store_buffer.f
-f rtl/l1/bft_store_buffer_chk.f
-f dv/cover/bft_l1_pipe_cov.f
dv/cover/bft_store_buffer_cov.sv
dv/unit/l1_pipe/tb_l1_sb.sv
