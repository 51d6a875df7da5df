-f rtl/pkg/bft_pkg.f
rtl/pkg/bft_sig_pkg.sv
rtl/l2/bft_l2_sig_hash.sv
rtl/l2/bft_l2_signature.sv
rtl/l2/bft_l2_signature_chk.sv
dv/unit/l2_signature/tb_l2_signature.sv
