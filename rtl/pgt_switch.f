+incdir+rtl/include
rtl/lib/pgt_sync_bit.v
rtl/lib/pgt_reset_sync.v
rtl/lib/pgt_sync_pulse.v
rtl/lib/pgt_sync_data.v
rtl/lib/pgt_async_fifo.v
rtl/lib/pgt_clock_gate.v
rtl/lib/pgt_ram_sp.v
rtl/lib/pgt_ram_1r1w.v
rtl/lib/pgt_ram_dual_clock.v
rtl/buffer/pgt_buf_alloc.v
rtl/buffer/pgt_buf_banks.v
rtl/buffer/pgt_buf_commit.v
rtl/buffer/pgt_buf_desc_pool.v
rtl/buffer/pgt_buf_free.v
rtl/buffer/pgt_buf_queues.v
rtl/buffer/pgt_buf_read.v
rtl/buffer/pgt_buf_refcount.v
rtl/buffer/pgt_buf_write_arb.v
rtl/buffer/pgt_buffer.v
rtl/common/pgt_rr_arbiter.v
rtl/common/pgt_commit_arb.v
rtl/common/pgt_time_follower.v
rtl/common/pgt_tick.v
rtl/egress/pgt_egress_guard.v
rtl/egress/pgt_egress_select.v
rtl/frer/pgt_frer_step.v
rtl/frer/pgt_frer_forward_ram.v
rtl/frer/pgt_frer_state.v
rtl/frer/pgt_frer_count.v
rtl/frer/pgt_frer_sweep.v
rtl/frer/pgt_frer_queue.v
rtl/frer/pgt_frer.v
rtl/gate/pgt_gate_time_add.v
rtl/gate/pgt_gate_time_diff.v
rtl/gate/pgt_gate_modulo.v
rtl/gate/pgt_gate_list_ram.v
rtl/gate/pgt_gate_list.v
rtl/gate/pgt_gate_reader.v
rtl/gate/pgt_gate_engine.v
rtl/gate/pgt_gate_align.v
rtl/gate/pgt_gate_sched.v
rtl/gate/pgt_gate_wake.v
rtl/lookup/pgt_lookup.v
rtl/lookup/pgt_lookup_hash.v
rtl/lookup/pgt_lookup_stream.v
rtl/lookup/pgt_lookup_table.v
rtl/regs/pgt_reg_counters.v
rtl/regs/pgt_reg_gate.v
rtl/regs/pgt_regfile.v
rtl/rx/pgt_rx_bridge.v
rtl/rx/pgt_rx_commit.v
rtl/rx/pgt_rx_core.v
rtl/rx/pgt_rx_port.v
rtl/tx/pgt_tx_bridge.v
rtl/tx/pgt_tx_core.v
rtl/tx/pgt_tx_port.v
rtl/power/pgt_power_ctrl.v
rtl/pgt_switch.v
