[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_rr_arbiter.v pgt_commit_arb.v pgt_commit_order_formal.sv --top pgt_commit_order_formal
prep -top pgt_commit_order_formal

[files]
rtl/common/pgt_rr_arbiter.v
rtl/common/pgt_commit_arb.v
rtl/include/pgt_defs.vh
dv/formal/pgt_commit_order_formal.sv
