rtl/l1/bft_store_buffer.sv
