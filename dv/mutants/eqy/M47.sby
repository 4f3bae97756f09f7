[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang --no-proc -DFORMAL -Irtl/include pgt_gate_reader.v pgt_gate_time_diff.v pgt_gate_time_add.v pgt_rr_arbiter.v pgt_gate_reader_closes.sv --top pgt_gate_reader_closes
# Keep case tables as logic, because the induction would start a ROM from any contents
proc -norom
prep -top pgt_gate_reader_closes

[files]
rtl/include rtl/include
rtl/gate/pgt_gate_reader.v
rtl/gate/pgt_gate_time_diff.v
rtl/gate/pgt_gate_time_add.v
rtl/common/pgt_rr_arbiter.v
dv/mutants/eqy/pgt_gate_reader_closes.sv
