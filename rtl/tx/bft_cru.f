rtl/tx/bft_cru.sv
