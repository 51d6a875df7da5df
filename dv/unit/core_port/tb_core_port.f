-f rtl/pkg/bft_pkg.f
-f rtl/lib/bft_lib.f
-f rtl/core/bft_core_port.f
-f rtl/core/bft_core_port_chk.f
-f dv/cover/bft_core_port_cov.f
dv/unit/core_port/tb_core_port.sv
