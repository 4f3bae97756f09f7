// Single-port RAM

module pgt_ram_sp #(
    parameter WIDTH = 128,
    parameter DEPTH = 1024,
    parameter ADDR_WIDTH = 10,
    parameter HOLD = 1
) (
    input                   clk,
    input                   enable,
    input                   write,
    input  [ADDR_WIDTH-1:0] address,
    input  [     WIDTH-1:0] write_data,
    output [     WIDTH-1:0] read_data,
    input                   sleep
);

  localparam MACRO_WIDTH = 128;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_WIDTH = 8;
  localparam WIDE_WIDTH = 256;
  localparam WIDE_DEPTH = 64;
  localparam WIDE_ADDR_WIDTH = 6;
  localparam FLOP_LIMIT_BITS = 4096;
`ifdef PGT_ASAP7
  localparam MACRO_LIBRARY = 1;
`else
  localparam MACRO_LIBRARY = 0;
`endif
  localparam USE_MACRO = MACRO_LIBRARY && (WIDTH == MACRO_WIDTH) &&
      (DEPTH % MACRO_DEPTH == 0) && (ADDR_WIDTH > MACRO_ADDR_WIDTH);
  localparam USE_WIDE = MACRO_LIBRARY && !USE_MACRO && (DEPTH == WIDE_DEPTH) &&
      (ADDR_WIDTH == WIDE_ADDR_WIDTH) && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  wire access;
  wire read;

  assign access = enable & ~sleep;
  assign read   = access & ~write;

`ifndef SYNTHESIS
`ifndef PGT_ASAP7
  // Report an access that sleep refused
  always @(posedge clk) begin
    if (enable && sleep) begin
      $display("%m: error: %s of address %0d refused in light sleep", write ? "write" : "read",
               address);
    end
  end
`endif
`endif

  generate
    if (USE_MACRO) begin : g_macro
      localparam ROWS = DEPTH / MACRO_DEPTH;
      localparam ROW_BITS = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      wire [ROW_BITS-1:0] row_select;
      wire [   WIDTH-1:0] row_data   [0:ROWS-1];
      reg  [ROW_BITS-1:0] row_q;
      genvar row;

      // Tile the array as rows of 256x128 macros
      assign row_select = address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_BITS-1:0] ROW_INDEX = row;

        fakeram_256x128 u_macro (
            .rd_out (row_data[row]),
            .addr_in(address[MACRO_ADDR_WIDTH-1:0]),
            .we_in  (write),
            .wd_in  (write_data),
            .clk    (clk),
            .ce_in  (access & (row_select == ROW_INDEX))
        );
      end

      always @(posedge clk) begin
        if (read) begin
          row_q <= row_select;
        end
      end

      // Keep the last word read, because a macro output is undefined after a
      // cycle without a read
      if (HOLD != 0) begin : g_hold
        reg             read_q;
        reg [WIDTH-1:0] hold_q;

        always @(posedge clk) begin
          read_q <= read;
          if (read_q) begin
            hold_q <= row_data[row_q];
          end
        end

        assign read_data = read_q ? row_data[row_q] : hold_q;
      end else begin : g_direct
        assign read_data = row_data[row_q];
      end
    end else if (USE_WIDE) begin : g_wide
      localparam COLUMNS = (WIDTH + WIDE_WIDTH - 1) / WIDE_WIDTH;
      localparam WORD_WIDTH = COLUMNS * WIDE_WIDTH;

      reg  [WORD_WIDTH-1:0] wide_write_data;
      // Waived: the pad bits above the word are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_WIDTH-1:0] wide_read_data;
      /* verilator lint_on UNUSEDSIGNAL */
      genvar column;

      // Place 64x256 macros side by side, padding the last one with zeros
      always @(*) begin
        wide_write_data = {WORD_WIDTH{1'b0}};
        wide_write_data[WIDTH-1:0] = write_data;
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram7_64x256 u_macro (
            .rd_out (wide_read_data[column*WIDE_WIDTH+:WIDE_WIDTH]),
            .addr_in(address),
            .we_in  (write),
            .wd_in  (wide_write_data[column*WIDE_WIDTH+:WIDE_WIDTH]),
            .clk    (clk),
            .ce_in  (access)
        );
      end

      // Keep the last word read, as for the deep macros
      if (HOLD != 0) begin : g_hold
        reg             read_q;
        reg [WIDTH-1:0] hold_q;

        always @(posedge clk) begin
          read_q <= read;
          if (read_q) begin
            hold_q <= wide_read_data[WIDTH-1:0];
          end
        end

        assign read_data = read_q ? wide_read_data[WIDTH-1:0] : hold_q;
      end else begin : g_direct
        assign read_data = wide_read_data[WIDTH-1:0];
      end
    end else begin : g_array
      reg [WIDTH-1:0] memory      [0:DEPTH-1];
      reg [WIDTH-1:0] read_data_q;

      // Access the behavioural array, which is also the synthesized storage
      always @(posedge clk) begin
        if (access && write) begin
          memory[address] <= write_data;
        end
        if (read) begin
          read_data_q <= memory[address];
        end
      end

      // Return X after a cycle without a read when the word is not held, as
      // the macros do, so that a reader that relies on it fails here
      if (HOLD != 0) begin : g_hold
        assign read_data = read_data_q;
      end else begin : g_direct
        reg read_q;

        always @(posedge clk) begin
          read_q <= read;
        end

        assign read_data = read_q ? read_data_q : {WIDTH{1'bx}};
      end
    end
  endgenerate

endmodule
