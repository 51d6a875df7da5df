rtl/l1/bft_l1_pipe_chk.sv
