// Leaf cell checker binds

bind pgt_async_fifo pgt_async_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_chk (.*);

bind pgt_sync_bit pgt_sync_bit_chk #(
    .WIDTH      (WIDTH),
    .STAGES     (STAGES),
    .RESET_VALUE(RESET_VALUE)
) u_chk (.*);

bind pgt_sync_pulse pgt_sync_pulse_chk u_chk (.*);

bind pgt_sync_data pgt_sync_data_chk #(.WIDTH(WIDTH)) u_chk (.*);

bind pgt_reset_sync pgt_reset_sync_chk #(.STAGES(STAGES)) u_chk (.*);

bind pgt_clock_gate pgt_clock_gate_chk u_chk (.*);

bind pgt_ram_sp pgt_ram_sp_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .HOLD      (HOLD)
) u_chk (.*);

bind pgt_ram_1r1w pgt_ram_1r1w_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .HOLD      (HOLD)
) u_chk (.*);

bind pgt_ram_dual_clock pgt_ram_dual_clock_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_chk (.*);
