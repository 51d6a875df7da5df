rtl/lib/bft_rst_sync.sv
rtl/lib/bft_ram_1rw.sv
rtl/lib/bft_ram_1r1w.sv
rtl/lib/bft_fifo.sv
rtl/lib/bft_fp_arb.sv
rtl/lib/bft_rr_arb.sv
rtl/lib/bft_lfsr.sv
