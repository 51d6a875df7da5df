rtl/tx/bft_backoff.sv
