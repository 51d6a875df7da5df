rtl/tx/bft_cru_chk.sv
