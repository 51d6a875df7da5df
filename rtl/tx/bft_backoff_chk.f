rtl/tx/bft_backoff_chk.sv
