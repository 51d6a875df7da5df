rtl/regs/bft_apb_regs.sv
