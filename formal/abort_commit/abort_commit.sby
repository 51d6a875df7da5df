[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bft_abort_commit_formal bft_pkg.sv bft_cru.sv bft_abort_commit.sv bft_abort_commit_formal.sv
prep -top bft_abort_commit_formal

[files]
rtl/pkg/bft_pkg.sv
rtl/tx/bft_cru.sv
rtl/tx/bft_abort_commit.sv
formal/abort_commit/bft_abort_commit_formal.sv
