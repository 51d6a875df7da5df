rtl/l1/bft_l1_pkg.sv
rtl/l1/bft_l1_state.sv
rtl/l1/bft_l1_bank_ports.sv
rtl/l1/bft_l1_ldq.sv
rtl/l1/bft_l1_sched.sv
rtl/l1/bft_l1_load.sv
rtl/l1/bft_l1_fill.sv
rtl/l1/bft_l1_drain.sv
rtl/l1/bft_l1_probe.sv
rtl/l1/bft_l1_pipe.sv
