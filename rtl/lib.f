rtl/lib/pgt_sync_bit.v
rtl/lib/pgt_reset_sync.v
rtl/lib/pgt_sync_pulse.v
rtl/lib/pgt_sync_data.v
rtl/lib/pgt_async_fifo.v
rtl/lib/pgt_clock_gate.v
rtl/lib/pgt_ram_sp.v
rtl/lib/pgt_ram_1r1w.v
rtl/lib/pgt_ram_dual_clock.v
