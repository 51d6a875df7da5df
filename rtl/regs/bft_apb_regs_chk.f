rtl/regs/bft_apb_regs_chk.sv
