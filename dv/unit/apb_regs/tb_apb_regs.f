-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/regs/bft_apb_regs.f
-f rtl/regs/bft_apb_regs_chk.f
-f dv/cover/bft_apb_regs_cov.f
dv/unit/apb_regs/tb_apb_regs.sv
