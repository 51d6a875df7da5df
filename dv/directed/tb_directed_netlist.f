+define+BFT_TB_LAYOUT
+define+BFT_TB_NETLIST
-f rtl/pkg/bft_pkg.f
-f rtl/lib/macros/bft_macros.f
dv/lib/bft_tb_pkg.sv
dv/model/bft_ref_pkg.sv
dv/model/bft_conflict_pkg.sv
+incdir+dv/directed
dv/directed/tb_directed.sv
