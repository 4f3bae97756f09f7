// Two-port RAM with separate read and write clocks

module pgt_ram_dual_clock #(
    parameter WIDTH = 46,
    parameter DEPTH = 32,
    parameter ADDR_WIDTH = 5
) (
    input                   write_clk,
    input                   write_enable,
    input  [ADDR_WIDTH-1:0] write_address,
    input  [     WIDTH-1:0] write_data,
    input                   read_clk,
    input                   read_enable,
    input  [ADDR_WIDTH-1:0] read_address,
    output [     WIDTH-1:0] read_data
);

  localparam MACRO_WIDTH = 46;
  localparam MACRO_DEPTH = 32;
  localparam MACRO_ADDR_WIDTH = 5;
`ifdef PGT_ASAP7
  localparam MACRO_LIBRARY = 1;
`else
  localparam MACRO_LIBRARY = 0;
`endif
  localparam USE_MACRO = MACRO_LIBRARY && (DEPTH <= MACRO_DEPTH) &&
      (ADDR_WIDTH <= MACRO_ADDR_WIDTH);

  generate
    if (USE_MACRO) begin : g_macro
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;

      reg  [MACRO_ADDR_WIDTH-1:0] macro_write_address;
      reg  [MACRO_ADDR_WIDTH-1:0] macro_read_address;
      reg  [       ROW_WIDTH-1:0] write_row_data;
      genvar column;

      // The top bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       ROW_WIDTH-1:0] row_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Place the word side by side in 32x46 register files
      always @(*) begin
        macro_write_address = {MACRO_ADDR_WIDTH{1'b0}};
        macro_write_address[ADDR_WIDTH-1:0] = write_address;
        macro_read_address = {MACRO_ADDR_WIDTH{1'b0}};
        macro_read_address[ADDR_WIDTH-1:0] = read_address;
        write_row_data = {ROW_WIDTH{1'b0}};
        write_row_data[WIDTH-1:0] = write_data;
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeregfile_32x46 u_macro (
            .rdata_out(row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (read_clk),
            .wclk     (write_clk),
            .wen_in   (write_enable),
            .ren_in   (read_enable),
            .raddr_in (macro_read_address),
            .waddr_in (macro_write_address),
            .wdata_in (write_row_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

      assign read_data = row_data[WIDTH-1:0];
    end else begin : g_array
      reg  [WIDTH-1:0] memory      [0:DEPTH-1];
      reg  [WIDTH-1:0] read_data_q;
      reg              read_q;
      wire             collision;

      // Return X on a read of the word whose write is presented at the read
      // edge. The clocks are unrelated, so the macros leave this case
      // undefined, and a design that relies on either value must fail here.
      assign collision = write_enable & read_enable & (write_address == read_address);

      always @(posedge write_clk) begin
        if (write_enable) begin
          memory[write_address] <= write_data;
        end
      end

      always @(posedge read_clk) begin
        read_q <= read_enable;
        if (read_enable) begin
          read_data_q <= collision ? {WIDTH{1'bx}} : memory[read_address];
        end
      end

      // Return X after a cycle without a read, as the macros may, so that a
      // reader that relies on the old word fails here
      assign read_data = read_q ? read_data_q : {WIDTH{1'bx}};
    end
  endgenerate

endmodule
