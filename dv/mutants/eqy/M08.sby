[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
# Take each copy from its own library, so that both keep the module name
read_slang -DFORMAL -Irtl/include --libmap pgt_buf_read.map pgt_buf_read.v gate/pgt_buf_read.v pgt_buf_read_lockstep.sv --top work.pgt_buf_read_lockstep_config
prep -top pgt_buf_read_lockstep

[files]
rtl/include rtl/include
gate/pgt_buf_read.v build/eqy/M08/gate/rtl/buffer/pgt_buf_read.v
rtl/buffer/pgt_buf_read.v
dv/mutants/eqy/pgt_buf_read_lockstep.sv

[file pgt_buf_read.map]
library gold pgt_buf_read.v;
library gate gate/pgt_buf_read.v;
