// Gate list RAM slice with registered access

module pgt_gate_list_ram #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 1024,
    parameter integer ADDR_WIDTH = 10
) (
    clk,
    rst_n,
    write_valid,
    write_address,
    write_data,
    read_valid,
    read_address,
    read_data
);

  input wire clk;
  input wire rst_n;
  input wire write_valid;
  input wire [ADDR_WIDTH-1:0] write_address;
  input wire [WIDTH-1:0] write_data;
  input wire read_valid;
  input wire [ADDR_WIDTH-1:0] read_address;
  output wire [WIDTH-1:0] read_data;

  // Register the access, so that the request logic ends at a register and not at the macro
  // pins. The read therefore returns its word two cycles after read_valid. Synthesis merges
  // the copies of slices of equal width.
  reg                  write_q;
  reg [ADDR_WIDTH-1:0] write_address_q;
  reg [     WIDTH-1:0] write_data_q;
  reg                  read_q;
  reg [ADDR_WIDTH-1:0] read_address_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      write_q <= write_valid;
      read_q <= read_valid;
    end
  end

  always @(posedge clk) begin
    write_address_q <= write_address;
    write_data_q <= write_data;
    read_address_q <= read_address;
  end

  pgt_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_q),
      .write_address(write_address_q),
      .write_data   (write_data_q),
      .read_enable  (read_q),
      .read_address (read_address_q),
      .read_data    (read_data)
  );

endmodule
