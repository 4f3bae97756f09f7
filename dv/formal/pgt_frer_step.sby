[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_frer_step.v pgt_frer_step_formal.sv --top pgt_frer_step_formal
prep -top pgt_frer_step_formal

[files]
rtl/frer/pgt_frer_step.v
prove: rtl/include/pgt_defs.vh
cover: build/formal/small/pgt_defs.vh
dv/formal/pgt_frer_step_formal.sv
