rtl/l2/bft_l2_pipe_chk.sv
rtl/l2/bft_l2_lookup_chk.sv
rtl/l2/bft_l2_signature_chk.sv
