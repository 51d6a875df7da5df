rtl/pkg/bft_pkg.sv
