-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/l2/bft_l2_pipe.f
-f rtl/l2/bft_l2_mshr.f
-f rtl/l2/bft_snoop.f
-f rtl/l2/bft_l2_pipe_chk.f
-f rtl/l2/bft_l2_mshr_chk.f
-f rtl/l2/bft_snoop_chk.f
-f dv/cover/bft_l2_cov.f
dv/cover/bft_l2_mshr_cov.sv
dv/lib/bft_tb_pkg.sv
dv/model/bft_ref_pkg.sv
dv/lib/bft_tb_chan.sv
dv/lib/bft_tb_net.sv
dv/lib/bft_tb_home.sv
dv/unit/l2_mshr/tb_l2_sys.sv
