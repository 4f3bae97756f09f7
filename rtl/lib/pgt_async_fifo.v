// Asynchronous FIFO

module pgt_async_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH_LOG2 = 4,
    // Keep 16 words or more in a dual-clock register file
    parameter REGISTER_FILE = (DEPTH_LOG2 >= 4) ? 1 : 0
) (
    input                 wr_clk,
    input                 wr_rst_n,
    input                 wr_valid,
    output                wr_ready,
    input  [   WIDTH-1:0] wr_data,
    output [DEPTH_LOG2:0] wr_used,
    input                 rd_clk,
    input                 rd_rst_n,
    output                rd_valid,
    input                 rd_ready,
    output [   WIDTH-1:0] rd_data,
    output [DEPTH_LOG2:0] rd_used
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam POINTER_BITS = DEPTH_LOG2 + 1;

  function automatic [POINTER_BITS-1:0] bin_to_gray;
    input [POINTER_BITS-1:0] bin;
    begin
      bin_to_gray = bin ^ (bin >> 1);
    end
  endfunction

  function automatic [POINTER_BITS-1:0] gray_to_bin;
    input [POINTER_BITS-1:0] gray;
    integer shift;
    begin
      gray_to_bin = gray;
      for (shift = 1; shift < POINTER_BITS; shift = shift + 1) begin
        gray_to_bin = gray_to_bin ^ (gray >> shift);
      end
    end
  endfunction

  wire                    wr_push;
  wire [POINTER_BITS-1:0] wr_bin_next;
  wire [POINTER_BITS-1:0] wr_used_next;
  wire [POINTER_BITS-1:0] wr_rd_gray;
  reg  [POINTER_BITS-1:0] wr_bin_q;
  reg  [POINTER_BITS-1:0] wr_gray_q;
  reg  [POINTER_BITS-1:0] wr_used_q;
  reg                     wr_ready_q;

  wire                    rd_pop;
  wire [POINTER_BITS-1:0] rd_bin_next;
  wire [POINTER_BITS-1:0] rd_used_next;
  wire [POINTER_BITS-1:0] rd_wr_gray;
  reg  [POINTER_BITS-1:0] rd_bin_q;
  reg  [POINTER_BITS-1:0] rd_gray_q;
  reg  [POINTER_BITS-1:0] rd_used_q;
  reg                     rd_valid_q;

  // Read enable of the register file, unused with the flop array
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    rd_read;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_push = wr_valid & wr_ready_q;

  // Bring the read pointer into the write domain
  pgt_sync_bit #(
      .WIDTH(POINTER_BITS)
  ) u_rd_pointer_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (wr_rd_gray)
  );

  // Advance the write pointer and fill level
  assign wr_bin_next  = wr_bin_q + {{DEPTH_LOG2{1'b0}}, wr_push};
  assign wr_used_next = wr_bin_next - gray_to_bin(wr_rd_gray);

  // Hold wr_ready low in reset and for the first cycle after it, so that no
  // word is taken while the pointers are cleared.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q   <= {POINTER_BITS{1'b0}};
      wr_gray_q  <= {POINTER_BITS{1'b0}};
      wr_used_q  <= {POINTER_BITS{1'b0}};
      wr_ready_q <= 1'b0;
    end else begin
      wr_bin_q   <= wr_bin_next;
      wr_gray_q  <= bin_to_gray(wr_bin_next);
      wr_used_q  <= wr_used_next;
      wr_ready_q <= ~wr_used_next[DEPTH_LOG2];
    end
  end

  assign wr_ready = wr_ready_q;
  assign wr_used  = wr_used_q;

  // Bring the write pointer into the read domain
  pgt_sync_bit #(
      .WIDTH(POINTER_BITS)
  ) u_wr_pointer_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (rd_wr_gray)
  );

  // Advance the read pointer and fill level
  assign rd_pop       = rd_valid_q & rd_ready;
  assign rd_bin_next  = rd_bin_q + {{DEPTH_LOG2{1'b0}}, rd_pop};
  assign rd_used_next = gray_to_bin(rd_wr_gray) - rd_bin_next;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q   <= {POINTER_BITS{1'b0}};
      rd_gray_q  <= {POINTER_BITS{1'b0}};
      rd_used_q  <= {POINTER_BITS{1'b0}};
      rd_valid_q <= 1'b0;
    end else begin
      rd_bin_q   <= rd_bin_next;
      rd_gray_q  <= bin_to_gray(rd_bin_next);
      rd_used_q  <= rd_used_next;
      rd_valid_q <= |rd_used_next;
    end
  end

  assign rd_valid = rd_valid_q;
  assign rd_used  = rd_used_q;

  // Store the words
  generate
    if (REGISTER_FILE != 0) begin : g_register_file
      // Read the next head in every cycle that leaves a word at the head, so
      // that the RAM's output register holds the head word. Such a row is
      // behind the synchronized write pointer, so it was written at least two
      // read cycles earlier and stays unwritten until it is popped.
      assign rd_read = |rd_used_next;

      pgt_ram_dual_clock #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(DEPTH_LOG2)
      ) u_ram (
          .write_clk    (wr_clk),
          .write_enable (wr_push),
          .write_address(wr_bin_q[DEPTH_LOG2-1:0]),
          .write_data   (wr_data),
          .read_clk     (rd_clk),
          .read_enable  (rd_read),
          .read_address (rd_bin_next[DEPTH_LOG2-1:0]),
          .read_data    (rd_data)
      );
    end else begin : g_flops
      reg [WIDTH-1:0] storage[0:DEPTH-1];

      assign rd_read = 1'b0;

      // Write the flop array
      always @(posedge wr_clk) begin
        if (wr_push) begin
          storage[wr_bin_q[DEPTH_LOG2-1:0]] <= wr_data;
        end
      end

      // Present the head word straight from the array
      assign rd_data = storage[rd_bin_q[DEPTH_LOG2-1:0]];
    end
  endgenerate

endmodule
