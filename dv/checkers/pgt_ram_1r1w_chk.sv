// Two-port RAM checker

module pgt_ram_1r1w_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6,
    parameter HOLD = 1
) (
    input                  clk,
    input                  write_enable,
    input [ADDR_WIDTH-1:0] write_address,
    input [     WIDTH-1:0] write_data,
    input                  read_enable,
    input [ADDR_WIDTH-1:0] read_address,
    input [     WIDTH-1:0] read_data
);

  logic last_write;
  logic [ADDR_WIDTH-1:0] last_write_address;
  logic [WIDTH-1:0] last_write_data;

  wire write_known;
  wire read_known;
  wire same_word;
  wire read_of_last_write;

  // Conditions for the properties
  assign write_known = !$isunknown({write_enable, write_address});
  assign read_known = !$isunknown({read_enable, read_address});
  assign same_word = read_address == write_address;
  assign read_of_last_write = read_enable && last_write && read_address == last_write_address;

  // Remember the last write. The flag is a bit so that it starts at zero
  // without a reset.
  always_ff @(posedge clk) begin
    last_write <= write_enable;
    last_write_address <= write_address;
    last_write_data <= write_data;
  end

  a_write_known :
  assert property (@(posedge clk) write_enable !== 1'b0 |-> write_known)
  else $error("X on write_enable or write_address");

  a_read_known :
  assert property (@(posedge clk) read_enable !== 1'b0 |-> read_known)
  else $error("X on read_enable or read_address");

  a_write_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH)
  else $error("write address %0d beyond depth %0d", write_address, DEPTH);

  a_read_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH)
  else $error("read address %0d beyond depth %0d", read_address, DEPTH);

  a_no_read_of_written_word :
  assert property (@(posedge clk) read_enable && write_enable |-> !same_word)
  else $error("read and write of address %0d in one cycle", read_address);

  a_read_after_write :
  assert property (@(posedge clk) read_of_last_write |=> read_data == $past(last_write_data))
  else $error("read did not return the word written in the cycle before");

  a_read_data_held :
  assert property (@(posedge clk) HOLD != 0 && !read_enable |=> $stable(read_data))
  else $error("read_data changed without a read");

  c_both_ports :
  cover property (@(posedge clk) read_enable && write_enable);

  c_read_after_write :
  cover property (@(posedge clk) read_of_last_write);

endmodule
