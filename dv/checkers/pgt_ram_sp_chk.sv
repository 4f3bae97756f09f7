// Single-port RAM checker

module pgt_ram_sp_chk #(
    parameter WIDTH = 128,
    parameter DEPTH = 1024,
    parameter ADDR_WIDTH = 10,
    parameter HOLD = 1,
    parameter WAKE_CYCLES = 4
) (
    input                  clk,
    input                  enable,
    input                  write,
    input [ADDR_WIDTH-1:0] address,
    input [     WIDTH-1:0] write_data,
    input [     WIDTH-1:0] read_data,
    input                  sleep
);

  localparam int HISTORY = (WAKE_CYCLES > 0) ? WAKE_CYCLES : 1;

  bit   [   HISTORY-1:0] sleep_history;
  logic                  waking;
  bit                    last_write;
  logic [ADDR_WIDTH-1:0] last_write_address;
  logic [     WIDTH-1:0] last_write_data;

  wire                   read;
  wire                   in_range;
  wire                   read_of_last_write;

  // Conditions for the properties
  assign read = enable && !write;
  assign in_range = 32'(address) < DEPTH;
  assign read_of_last_write = read && last_write && address == last_write_address;

  // Remember sleep over the wake time. The history and last_write are bits so
  // that they start at zero without a reset.
  always_ff @(posedge clk) begin
    sleep_history <= (sleep_history << 1) | HISTORY'(sleep);
  end

  assign waking = (WAKE_CYCLES > 0) && (sleep_history != '0);

  // Remember the last write
  always_ff @(posedge clk) begin
    last_write <= enable && write;
    last_write_address <= address;
    last_write_data <= write_data;
  end

  a_known :
  assert property (@(posedge clk) enable !== 1'b0 |-> !$isunknown({enable, write, address}))
  else $error("X on enable, write or address");

  a_sleep_known :
  assert property (@(posedge clk) !$isunknown(sleep))
  else $error("X on sleep");

  a_address_range :
  assert property (@(posedge clk) enable |-> in_range)
  else $error("address %0d beyond depth %0d", address, DEPTH);

  a_no_access_asleep :
  assert property (@(posedge clk) enable |-> !sleep)
  else $error("access while sleep is high");

  a_no_access_waking :
  assert property (@(posedge clk) enable |-> !waking)
  else $error("access within %0d cycles after sleep fell", WAKE_CYCLES);

  a_read_after_write :
  assert property (@(posedge clk) read_of_last_write |=> read_data == $past(last_write_data))
  else $error("read did not return the word written in the cycle before");

  a_read_data_held :
  assert property (@(posedge clk) HOLD != 0 && !read |=> $stable(read_data))
  else $error("read_data changed without a read");

  c_back_to_back_read :
  cover property (@(posedge clk) read ##1 read);

  c_write_then_read :
  cover property (@(posedge clk) enable && write ##1 read);

  c_sleep :
  cover property (@(posedge clk) $rose(sleep));

  c_wake :
  cover property (@(posedge clk) $fell(sleep) ##WAKE_CYCLES enable);

endmodule
