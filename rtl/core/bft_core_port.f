rtl/core/bft_core_port.sv
