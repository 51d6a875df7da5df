rtl/tx/bft_abort_commit_chk.sv
