rtl/l2/bft_l2_pipe_chk.sv
