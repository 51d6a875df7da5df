-f rtl/bft_top.f
-f rtl/core/bft_core_port_chk.f
-f rtl/l1/bft_l1_mshr_chk.f
-f rtl/l1/bft_l1_pipe_chk.f
-f rtl/l1/bft_store_buffer_chk.f
-f rtl/l2/bft_l2_mshr_chk.f
-f rtl/l2/bft_l2_pipe_chk.f
-f rtl/l2/bft_snoop_chk.f
-f rtl/regs/bft_apb_regs_chk.f
-f rtl/tx/bft_abort_commit_chk.f
-f rtl/tx/bft_backoff_chk.f
-f rtl/tx/bft_cru_chk.f
-f rtl/lib/bft_lib_chk.f
-f dv/cover/bft_cover.f
dv/lib/bft_tb_pkg.sv
dv/model/bft_ref_pkg.sv
dv/model/bft_conflict_pkg.sv
dv/lib/bft_tb_chan.sv
dv/lib/bft_tb_net.sv
dv/lib/bft_tb_home.sv
dv/lib/bft_tb_core.sv
+incdir+dv/top
dv/top/tb_top.sv
