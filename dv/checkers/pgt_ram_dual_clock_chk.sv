// Dual-clock RAM checker

module pgt_ram_dual_clock_chk #(
    parameter WIDTH = 46,
    parameter DEPTH = 32,
    parameter ADDR_WIDTH = 5
) (
    input                  write_clk,
    input                  write_enable,
    input [ADDR_WIDTH-1:0] write_address,
    // The data is left to the user's own checks
    /* verilator lint_off UNUSEDSIGNAL */
    input [     WIDTH-1:0] write_data,
    input [     WIDTH-1:0] read_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input                  read_clk,
    input                  read_enable,
    input [ADDR_WIDTH-1:0] read_address
);

  wire write_known;
  wire read_known;

  assign write_known = !$isunknown({write_enable, write_address});
  assign read_known  = !$isunknown({read_enable, read_address});

  a_write_known :
  assert property (@(posedge write_clk) write_enable !== 1'b0 |-> write_known)
  else $error("X on write_enable or write_address");

  a_read_known :
  assert property (@(posedge read_clk) read_enable !== 1'b0 |-> read_known)
  else $error("X on read_enable or read_address");

  a_write_range :
  assert property (@(posedge write_clk) write_enable |-> 32'(write_address) < DEPTH)
  else $error("write address %0d beyond depth %0d", write_address, DEPTH);

  a_read_range :
  assert property (@(posedge read_clk) read_enable |-> 32'(read_address) < DEPTH)
  else $error("read address %0d beyond depth %0d", read_address, DEPTH);

  // Sample the write port at the read edge, as the behavioural array does
  a_no_read_of_written_word :
  assert property (@(posedge read_clk) read_enable && write_enable |-> read_address != write_address)
  else $error("read of address %0d while it is written", read_address);

  c_both_ports :
  cover property (@(posedge read_clk) read_enable && write_enable);

endmodule
