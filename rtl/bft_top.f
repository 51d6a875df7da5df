-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/core/bft_core_port.f
-f rtl/l1/bft_l1_pipe.f
-f rtl/l1/bft_store_buffer.f
-f rtl/l1/bft_l1_mshr.f
-f rtl/l2/bft_l2_pipe.f
-f rtl/l2/bft_l2_mshr.f
-f rtl/l2/bft_snoop.f
-f rtl/tx/bft_cru.f
-f rtl/tx/bft_abort_commit.f
-f rtl/tx/bft_backoff.f
-f rtl/regs/bft_apb_regs.f
rtl/top/bft_top.sv
