[tasks]
prove proofs flops
cover covers flops
prove_ram proofs ram
cover_ram covers ram
prove_macro proofs macro

[options]
proofs: mode prove
covers: mode cover
covers: depth 60
multiclock on

[engines]
proofs: abc pdr
covers: smtbmc yices

[script]
flops: read_slang -DFORMAL pgt_async_fifo.v pgt_sync_bit.v pgt_ram_dual_clock.v pgt_fifo_formal.sv --top pgt_fifo_formal
ram: read_slang -DFORMAL pgt_async_fifo.v pgt_sync_bit.v pgt_ram_dual_clock.v pgt_fifo_formal.sv --top pgt_fifo_formal -G REGISTER_FILE=1
macro: read_slang -DFORMAL -DPGT_ASAP7 pgt_async_fifo.v pgt_sync_bit.v pgt_ram_dual_clock.v fakeregfile_32x46.v pgt_fifo_formal.sv --top pgt_fifo_formal -G REGISTER_FILE=1
prep -top pgt_fifo_formal
setundef -anyseq

[files]
rtl/lib/pgt_async_fifo.v
rtl/lib/pgt_sync_bit.v
rtl/lib/pgt_ram_dual_clock.v
dv/models/fakeregfile_32x46.v
dv/formal/pgt_fifo_formal.sv
