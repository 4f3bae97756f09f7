// Buffer reference counts

module pgt_buf_refcount (
    clk,
    rst_n,
    buf_read_release_valid,
    buf_read_release_queue,
    buf_read_release_first,
    buf_read_release_cells,
    buf_commit_op_valid,
    buf_commit_op_ready,
    buf_commit_op_set,
    buf_commit_op_first,
    buf_commit_op_cells,
    buf_commit_op_count,
    buf_abort_release_valid,
    buf_abort_release_ready,
    buf_abort_release_queue,
    buf_abort_release_first,
    buf_abort_release_cells,
    buf_flush_release_valid,
    buf_flush_release_ready,
    buf_flush_release_queue,
    buf_flush_release_first,
    buf_flush_release_cells,
    buf_room,
    buf_release_valid,
    buf_release_queue,
    buf_release_cells,
    buf_free_push_valid,
    buf_free_push_first,
    buf_free_push_cells
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire buf_read_release_valid;
  input wire [PGT_QUEUE_WIDTH-1:0] buf_read_release_queue;
  input wire [PGT_CELL_WIDTH-1:0] buf_read_release_first;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_read_release_cells;

  input wire buf_commit_op_valid;
  output wire buf_commit_op_ready;
  input wire buf_commit_op_set;
  input wire [PGT_CELL_WIDTH-1:0] buf_commit_op_first;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_commit_op_cells;
  input wire [PGT_REFCOUNT_WIDTH-1:0] buf_commit_op_count;

  input wire buf_abort_release_valid;
  output wire buf_abort_release_ready;
  input wire [PGT_QUEUE_WIDTH-1:0] buf_abort_release_queue;
  input wire [PGT_CELL_WIDTH-1:0] buf_abort_release_first;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_abort_release_cells;

  input wire buf_flush_release_valid;
  output wire buf_flush_release_ready;
  input wire [PGT_QUEUE_WIDTH-1:0] buf_flush_release_queue;
  input wire [PGT_CELL_WIDTH-1:0] buf_flush_release_first;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_flush_release_cells;

  input wire buf_room;

  output wire buf_release_valid;
  output wire [PGT_QUEUE_WIDTH-1:0] buf_release_queue;
  output wire [PGT_CELL_COUNT_WIDTH-1:0] buf_release_cells;

  output reg buf_free_push_valid;
  output reg [PGT_CELL_WIDTH-1:0] buf_free_push_first;
  output reg [PGT_CELL_COUNT_WIDTH-1:0] buf_free_push_cells;

  localparam [1:0] OP_SET = 2'd0;
  localparam [1:0] OP_DEC = 2'd1;
  localparam [1:0] OP_FREE = 2'd2;

  wire                            buf_commit_take;
  wire                            buf_abort_take;
  wire                            buf_flush_take;
  wire                            buf_enter_valid;
  reg  [                     1:0] buf_enter_kind;
  reg  [      PGT_CELL_WIDTH-1:0] buf_enter_first;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_enter_cells;
  reg  [     PGT_QUEUE_WIDTH-1:0] buf_enter_queue;
  wire                            buf_enter_read;

  reg                             buf_op_valid_s1;
  reg  [                     1:0] buf_op_kind_s1;
  reg  [      PGT_CELL_WIDTH-1:0] buf_op_first_s1;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_op_cells_s1;
  reg  [  PGT_REFCOUNT_WIDTH-1:0] buf_op_count_s1;
  wire                            buf_write_s1;
  wire [  PGT_REFCOUNT_WIDTH-1:0] buf_stored_s1;
  wire [  PGT_REFCOUNT_WIDTH-1:0] buf_current_s1;
  wire [  PGT_REFCOUNT_WIDTH-1:0] buf_result_s1;

  reg                             buf_written_valid_s2;
  reg  [      PGT_CELL_WIDTH-1:0] buf_written_first_s2;
  reg  [  PGT_REFCOUNT_WIDTH-1:0] buf_written_count_s2;

  // Serve one operation per cycle, read engine first
  assign buf_commit_op_ready = !buf_read_release_valid && (buf_commit_op_set || buf_room);
  assign buf_commit_take = buf_commit_op_valid && buf_commit_op_ready;
  assign buf_abort_release_ready = !buf_read_release_valid && !buf_commit_op_valid && buf_room;
  assign buf_abort_take = buf_abort_release_valid && buf_abort_release_ready;
  assign buf_flush_release_ready = !buf_read_release_valid && !buf_commit_op_valid &&
      !buf_abort_release_valid &&
      buf_room;
  assign buf_flush_take = buf_flush_release_valid && buf_flush_release_ready;
  assign buf_enter_valid = buf_read_release_valid || buf_commit_take || buf_abort_take ||
      buf_flush_take;

  always @(*) begin
    if (buf_read_release_valid) begin
      buf_enter_kind  = OP_DEC;
      buf_enter_first = buf_read_release_first;
      buf_enter_cells = buf_read_release_cells;
      buf_enter_queue = buf_read_release_queue;
    end else if (buf_commit_op_valid) begin
      buf_enter_kind  = buf_commit_op_set ? OP_SET : OP_FREE;
      buf_enter_first = buf_commit_op_first;
      buf_enter_cells = buf_commit_op_cells;
      buf_enter_queue = {PGT_QUEUE_WIDTH{1'b0}};
    end else if (buf_abort_release_valid) begin
      buf_enter_kind  = OP_DEC;
      buf_enter_first = buf_abort_release_first;
      buf_enter_cells = buf_abort_release_cells;
      buf_enter_queue = buf_abort_release_queue;
    end else begin
      buf_enter_kind  = OP_DEC;
      buf_enter_first = buf_flush_release_first;
      buf_enter_cells = buf_flush_release_cells;
      buf_enter_queue = buf_flush_release_queue;
    end
  end

  // Reduce the queue cell count with every decrement
  assign buf_release_valid = buf_read_release_valid || buf_abort_take || buf_flush_take;
  assign buf_release_queue = buf_enter_queue;
  assign buf_release_cells = buf_enter_cells;

  // Skip the read that would meet this cycle's write, and forward instead
  assign buf_enter_read = buf_enter_valid && (buf_enter_kind == OP_DEC) &&
      !(buf_write_s1 && (buf_op_first_s1 == buf_enter_first));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_op_valid_s1 <= 1'b0;
      buf_op_kind_s1  <= OP_SET;
    end else begin
      buf_op_valid_s1 <= buf_enter_valid;
      buf_op_kind_s1  <= buf_enter_kind;
    end
  end

  always @(posedge clk) begin
    if (buf_enter_valid) begin
      buf_op_first_s1 <= buf_enter_first;
      buf_op_cells_s1 <= buf_enter_cells;
      buf_op_count_s1 <= buf_commit_op_count;
    end
  end

  // Set or decrement, taking the newest value in flight
  assign buf_current_s1 = (buf_written_valid_s2 && (buf_written_first_s2 == buf_op_first_s1)) ?
      buf_written_count_s2 : buf_stored_s1;
  assign buf_result_s1 = (buf_op_kind_s1 == OP_SET) ? buf_op_count_s1 : buf_current_s1 - 1'b1;
  assign buf_write_s1 = buf_op_valid_s1 && (buf_op_kind_s1 != OP_FREE);

  pgt_ram_1r1w #(
      .WIDTH     (PGT_REFCOUNT_WIDTH),
      .DEPTH     (PGT_CELLS),
      .ADDR_WIDTH(PGT_CELL_WIDTH)
  ) u_count (
      .clk          (clk),
      .write_enable (buf_write_s1),
      .write_address(buf_op_first_s1),
      .write_data   (buf_result_s1),
      .read_enable  (buf_enter_read),
      .read_address (buf_enter_first),
      .read_data    (buf_stored_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_written_valid_s2 <= 1'b0;
      buf_written_first_s2 <= {PGT_CELL_WIDTH{1'b0}};
      buf_written_count_s2 <= {PGT_REFCOUNT_WIDTH{1'b0}};
    end else begin
      buf_written_valid_s2 <= buf_write_s1;
      buf_written_first_s2 <= buf_op_first_s1;
      buf_written_count_s2 <= buf_result_s1;
    end
  end

  // Hand a dead frame to the free walker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_free_push_valid <= 1'b0;
      buf_free_push_first <= {PGT_CELL_WIDTH{1'b0}};
      buf_free_push_cells <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else begin
      buf_free_push_valid <= buf_op_valid_s1 && ((buf_op_kind_s1 == OP_FREE) ||
          ((buf_op_kind_s1 == OP_DEC) && (buf_result_s1 == {PGT_REFCOUNT_WIDTH{1'b0}})));
      buf_free_push_first <= buf_op_first_s1;
      buf_free_push_cells <= buf_op_cells_s1;
    end
  end

endmodule
