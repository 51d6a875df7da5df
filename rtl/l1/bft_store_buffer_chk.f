rtl/l1/bft_store_buffer_chk.sv
