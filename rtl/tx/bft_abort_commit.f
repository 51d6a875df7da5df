rtl/tx/bft_abort_commit.sv
