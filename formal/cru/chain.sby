[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bft_cru_chain_formal bft_pkg.sv bft_cru.sv bft_cru_chain_formal.sv
prep -top bft_cru_chain_formal

[files]
rtl/pkg/bft_pkg.sv
rtl/tx/bft_cru.sv
formal/cru/bft_cru_chain_formal.sv
