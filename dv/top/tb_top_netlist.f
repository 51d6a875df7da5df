+define+BFT_TB_LAYOUT
+define+BFT_TB_NETLIST
-f rtl/pkg/bft_pkg.f
-f rtl/lib/macros/bft_macros.f
dv/cover/bft_cover_pkg.sv
dv/lib/bft_tb_pkg.sv
dv/model/bft_ref_pkg.sv
dv/model/bft_conflict_pkg.sv
dv/lib/bft_tb_chan.sv
dv/lib/bft_tb_net.sv
dv/lib/bft_tb_home.sv
dv/lib/bft_tb_core.sv
+incdir+dv/top
dv/top/tb_top.sv
