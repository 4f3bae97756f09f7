// FRER output queue

module pgt_frer_queue (
    clk,
    rst_n,
    push_valid,
    push_data,
    out_valid,
    out_ready,
    out_data,
    queue_count
);

  `include "pgt_defs.vh"

  localparam integer DEPTH_LOG2 = 3;
  localparam integer DEPTH = 1 << DEPTH_LOG2;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [PGT_CMT_WIDTH-1:0] push_data;
  output wire out_valid;
  input wire out_ready;
  output wire [PGT_CMT_WIDTH-1:0] out_data;
  output reg [DEPTH_LOG2:0] queue_count;

  reg  [PGT_CMT_WIDTH-1:0] queue_slot [0:DEPTH-1];
  reg  [   DEPTH_LOG2-1:0] queue_head;
  reg  [   DEPTH_LOG2-1:0] queue_tail;
  wire                     queue_pop;

  // Gate with the reset level, as the count is undefined until the first clock
  // edge in reset
  assign out_valid = rst_n && (queue_count != {(DEPTH_LOG2 + 1) {1'b0}});
  assign out_data  = queue_slot[queue_head];
  assign queue_pop = out_valid && out_ready;

  // Store a record at the tail
  always @(posedge clk) begin
    if (push_valid) begin
      queue_slot[queue_tail] <= push_data;
    end
  end

  // Move the pointers and the count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= {DEPTH_LOG2{1'b0}};
      queue_tail  <= {DEPTH_LOG2{1'b0}};
      queue_count <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (push_valid) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      if (push_valid && !queue_pop) begin
        queue_count <= queue_count + 1'b1;
      end else if (!push_valid && queue_pop) begin
        queue_count <= queue_count - 1'b1;
      end
    end
  end

endmodule
