-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/lib/bft_lib_chk.f
dv/unit/lib/tb_fifo_lane.sv
dv/unit/lib/tb_fifo.sv
