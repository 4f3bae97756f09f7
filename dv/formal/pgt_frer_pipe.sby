[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. pgt_ram_1r1w.v pgt_frer_step.v pgt_frer_forward_ram.v pgt_frer_state.v pgt_frer_pipe_formal.sv --top pgt_frer_pipe_formal
prep -top pgt_frer_pipe_formal
setundef -anyseq

[files]
rtl/lib/pgt_ram_1r1w.v
rtl/frer/pgt_frer_step.v
rtl/frer/pgt_frer_forward_ram.v
rtl/frer/pgt_frer_state.v
build/formal/small/pgt_defs.vh
dv/formal/pgt_frer_pipe_formal.sv
