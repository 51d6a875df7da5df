rtl/pkg/bft_l2_pkg.sv
rtl/pkg/bft_sig_pkg.sv
rtl/l2/bft_l2_victim_sel.sv
rtl/l2/bft_l2_arb.sv
rtl/l2/bft_l2_lookup.sv
rtl/l2/bft_l2_fill_queue.sv
rtl/l2/bft_l2_req_buf.sv
rtl/l2/bft_l2_data.sv
rtl/l2/bft_l2_update.sv
rtl/l2/bft_l2_sig_hash.sv
rtl/l2/bft_l2_signature.sv
rtl/l2/bft_l2_pipe.sv
