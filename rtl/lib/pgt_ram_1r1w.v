// Two-port RAM, one read and one write

module pgt_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6,
    parameter HOLD = 1
) (
    input                   clk,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] write_address,
    input  [     WIDTH-1:0] write_data,
    input                   read_enable,
    input  [ADDR_WIDTH-1:0] read_address,
    output [     WIDTH-1:0] read_data
);

  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_WIDTH = 7;
  localparam FLOP_LIMIT_BITS = 4096;
`ifdef PGT_ASAP7
  localparam MACRO_LIBRARY = 1;
`else
  localparam MACRO_LIBRARY = 0;
`endif
  localparam USE_MACRO = MACRO_LIBRARY && (WIDTH * DEPTH > FLOP_LIMIT_BITS) &&
      (DEPTH % MACRO_DEPTH == 0) && (ADDR_WIDTH > MACRO_ADDR_WIDTH);

  generate
    if (USE_MACRO) begin : g_macro
      localparam ROWS = DEPTH / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_BITS = ADDR_WIDTH - MACRO_ADDR_WIDTH;
      localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;

      wire [      ROW_BITS-1:0] write_row;
      wire [      ROW_BITS-1:0] read_row;
      reg  [     ROW_WIDTH-1:0] write_row_data;
      wire [ROWS*ROW_WIDTH-1:0] row_data;
      reg  [      ROW_BITS-1:0] row_q;
      genvar row;
      genvar column;

      // Tile the array as rows of 128x64 register files, one word per row
      assign write_row = write_address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign read_row  = read_address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      always @(*) begin
        write_row_data = {ROW_WIDTH{1'b0}};
        write_row_data[WIDTH-1:0] = write_data;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW_INDEX = row;

        wire row_write;
        wire row_read;

        assign row_write = write_enable & (write_row == ROW_INDEX);
        assign row_read  = read_enable & (read_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .rdata_out(row_data[row*ROW_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .raddr_in (read_address[MACRO_ADDR_WIDTH-1:0]),
              .waddr_in (write_address[MACRO_ADDR_WIDTH-1:0]),
              .wdata_in (write_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      always @(posedge clk) begin
        if (read_enable) begin
          row_q <= read_row;
        end
      end

      // Keep the last word read, because a macro output is undefined after a
      // cycle without a read
      if (HOLD != 0) begin : g_hold
        reg             read_q;
        reg [WIDTH-1:0] hold_q;

        always @(posedge clk) begin
          read_q <= read_enable;
          if (read_q) begin
            hold_q <= row_data[row_q*ROW_WIDTH+:WIDTH];
          end
        end

        assign read_data = read_q ? row_data[row_q*ROW_WIDTH+:WIDTH] : hold_q;
      end else begin : g_direct
        assign read_data = row_data[row_q*ROW_WIDTH+:WIDTH];
      end
    end else begin : g_array
      reg  [WIDTH-1:0] memory      [0:DEPTH-1];
      reg  [WIDTH-1:0] read_data_q;
      wire             collision;

      // Return X on a read of the word being written. The macros leave this
      // case undefined, and a design that relies on either value must fail
      // here.
      assign collision = write_enable & read_enable & (write_address == read_address);

      always @(posedge clk) begin
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
        if (read_enable) begin
          read_data_q <= collision ? {WIDTH{1'bx}} : memory[read_address];
        end
      end

      // Return X after a cycle without a read when the word is not held, as
      // the macros do, so that a reader that relies on it fails here
      if (HOLD != 0) begin : g_hold
        assign read_data = read_data_q;
      end else begin : g_direct
        reg read_q;

        always @(posedge clk) begin
          read_q <= read_enable;
        end

        assign read_data = read_q ? read_data_q : {WIDTH{1'bx}};
      end
    end
  endgenerate

endmodule
