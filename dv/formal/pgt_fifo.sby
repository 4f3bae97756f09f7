[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL pgt_async_fifo.v pgt_sync_bit.v pgt_fifo_formal.sv --top pgt_fifo_formal
prep -top pgt_fifo_formal

[files]
rtl/lib/pgt_async_fifo.v
rtl/lib/pgt_sync_bit.v
dv/formal/pgt_fifo_formal.sv
