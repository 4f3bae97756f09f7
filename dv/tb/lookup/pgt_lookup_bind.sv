// Lookup bench checker binds

bind pgt_ram_sp pgt_ram_sp_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_chk (.*);
