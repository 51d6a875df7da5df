rtl/regs/bft_regs_pkg.sv
rtl/regs/bft_apb_regs.sv
