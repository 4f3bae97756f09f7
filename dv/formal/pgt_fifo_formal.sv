// Asynchronous FIFO order and occupancy proof harness

module pgt_fifo_formal #(
    parameter integer REGISTER_FILE = 0
) (
    input wire wr_clk,
    input wire rd_clk,
    input wire wr_valid,
    input wire rd_ready
);

  localparam integer WIDTH = 4;
  localparam integer DEPTH_LOG2 = 2;
  localparam integer DEPTH = 1 << DEPTH_LOG2;

  reg              init_done = 1'b0;
  reg              wr_rst_n = 1'b0;
  reg              rd_rst_n = 1'b0;
  reg  [WIDTH-1:0] wr_count = {WIDTH{1'b0}};
  reg  [WIDTH-1:0] rd_count = {WIDTH{1'b0}};
  wire             wr_ready;
  wire             rd_valid;
  wire [WIDTH-1:0] rd_data;
  wire [DEPTH_LOG2:0] wr_used;
  wire [DEPTH_LOG2:0] rd_used;

  pgt_async_fifo #(
      .WIDTH        (WIDTH),
      .DEPTH_LOG2   (DEPTH_LOG2),
      .REGISTER_FILE(REGISTER_FILE)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_count),
      .wr_used (wr_used),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .rd_used (rd_used)
  );

  // Release both resets after the first edge of each clock
  always @(posedge wr_clk) begin
    wr_rst_n <= 1'b1;
  end

  always @(posedge rd_clk) begin
    rd_rst_n <= 1'b1;
  end

  // Write an incrementing sequence
  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_valid && wr_ready) wr_count <= wr_count + 1'b1;
  end

  // Every word leaves once, in order
  always @(posedge rd_clk) begin
    if (rd_rst_n && rd_valid && rd_ready) begin
      assert (rd_data == rd_count);
      rd_count <= rd_count + 1'b1;
    end
  end

  // Never more words words_inside than the depth
  wire [WIDTH-1:0] words_inside = wr_count - rd_count;
  always @(*) begin
    assert (words_inside <= DEPTH);
  end

  // Never read a register file row while it is written
  wire row_collision = u_fifo.rd_read && u_fifo.wr_push &&
      (u_fifo.rd_bin_next[DEPTH_LOG2-1:0] == u_fifo.wr_bin_q[DEPTH_LOG2-1:0]);
  always @(posedge rd_clk) begin
    if (rd_rst_n) assert (!row_collision);
  end

  // Reach a full FIFO and a sequence wrap
  always @(posedge rd_clk) begin
    cover (rd_count == 4'd5);
    cover (wr_used == 3'd4);
  end

endmodule
