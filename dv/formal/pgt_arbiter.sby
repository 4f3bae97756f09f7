[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. pgt_rr_arbiter.v pgt_arbiter_formal.sv --top pgt_arbiter_formal
prep -top pgt_arbiter_formal

[files]
rtl/common/pgt_rr_arbiter.v
rtl/include/pgt_defs.vh
dv/formal/pgt_arbiter_formal.sv
