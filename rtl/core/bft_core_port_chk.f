rtl/core/bft_core_port_chk.sv
