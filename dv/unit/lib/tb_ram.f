+define+BFT_ASAP7_MACROS
-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/lib/bft_lib_chk.f
-f rtl/lib/macros/bft_macros.f
dv/unit/lib/tb_ram_1r1w_pair.sv
dv/unit/lib/tb_ram_1rw_pair.sv
dv/unit/lib/tb_ram.sv
