[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang bft_pkg.sv bft_fp_arb.sv bft_rr_arb.sv bft_l1_mshr_pkg.sv bft_l1_mshr_merge.sv bft_l1_mshr_req.sv bft_l1_mshr_load.sv bft_l1_mshr.sv bft_l1_mshr_formal.sv --top bft_l1_mshr_formal
prep -top bft_l1_mshr_formal

[files]
rtl/pkg/bft_pkg.sv
rtl/lib/bft_fp_arb.sv
rtl/lib/bft_rr_arb.sv
rtl/l1/bft_l1_mshr_pkg.sv
rtl/l1/bft_l1_mshr_merge.sv
rtl/l1/bft_l1_mshr_req.sv
rtl/l1/bft_l1_mshr_load.sv
rtl/l1/bft_l1_mshr.sv
formal/l1_mshr/bft_l1_mshr_formal.sv
