-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/tx/bft_backoff.f
-f rtl/tx/bft_backoff_chk.f
dv/unit/backoff/tb_backoff.sv
