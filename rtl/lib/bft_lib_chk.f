rtl/lib/bft_fifo_chk.sv
rtl/lib/bft_rr_arb_chk.sv
rtl/lib/bft_lfsr_chk.sv
