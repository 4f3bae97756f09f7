// Buffer queues

module pgt_buf_queues (
    clk,
    rst_n,
    buf_port_enable,
    buf_reserve_valid,
    buf_reserve_class,
    buf_reserve_mask,
    buf_reserve_cells,
    buf_enq_valid,
    buf_enq_ready,
    buf_enq_queue,
    buf_enq_first,
    buf_enq_length,
    buf_enq_cells,
    buf_enq_rtag,
    buf_enq_seq_valid,
    buf_deq_valid,
    buf_deq_class,
    buf_release_valid,
    buf_release_queue,
    buf_release_cells,
    buf_flush_valid,
    buf_flush_ready,
    buf_flush_queue,
    buf_flush_first,
    buf_flush_cells,
    buf_head_valid,
    buf_head_first,
    buf_head_length,
    buf_head_cells,
    buf_head_rtag,
    buf_head_seq_valid,
    buf_queue_cells,
    free_desc
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [PGT_PORTS-1:0] buf_port_enable;

  input wire buf_reserve_valid;
  input wire [PGT_CLASS_WIDTH-1:0] buf_reserve_class;
  input wire [PGT_PORTS-1:0] buf_reserve_mask;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_reserve_cells;

  input wire buf_enq_valid;
  output wire buf_enq_ready;
  input wire [PGT_QUEUE_WIDTH-1:0] buf_enq_queue;
  input wire [PGT_CELL_WIDTH-1:0] buf_enq_first;
  input wire [PGT_LENGTH_WIDTH-1:0] buf_enq_length;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_enq_cells;
  input wire buf_enq_rtag;
  input wire buf_enq_seq_valid;

  input wire [PGT_PORTS-1:0] buf_deq_valid;
  input wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] buf_deq_class;

  input wire buf_release_valid;
  input wire [PGT_QUEUE_WIDTH-1:0] buf_release_queue;
  input wire [PGT_CELL_COUNT_WIDTH-1:0] buf_release_cells;

  output reg buf_flush_valid;
  input wire buf_flush_ready;
  output reg [PGT_QUEUE_WIDTH-1:0] buf_flush_queue;
  output reg [PGT_CELL_WIDTH-1:0] buf_flush_first;
  output reg [PGT_CELL_COUNT_WIDTH-1:0] buf_flush_cells;

  output wire [PGT_QUEUES-1:0] buf_head_valid;
  output wire [PGT_QUEUES*PGT_CELL_WIDTH-1:0] buf_head_first;
  output wire [PGT_QUEUES*PGT_LENGTH_WIDTH-1:0] buf_head_length;
  output wire [PGT_QUEUES*PGT_CELL_COUNT_WIDTH-1:0] buf_head_cells;
  output wire [PGT_QUEUES-1:0] buf_head_rtag;
  output wire [PGT_QUEUES-1:0] buf_head_seq_valid;
  output wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] buf_queue_cells;
  output reg [PGT_FREE_DESC_WIDTH-1:0] free_desc;

  localparam integer ENTRY_WIDTH = PGT_CELL_WIDTH + PGT_LENGTH_WIDTH + PGT_CELL_COUNT_WIDTH + 2;
  localparam integer COUNT_WIDTH = PGT_QUEUE_CELLS_WIDTH;
  localparam integer TALLY_WIDTH = 4;

  wire [               PGT_QUEUES-1:0] buf_body_any;
  wire [               PGT_QUEUES-1:0] buf_body_single;
  wire [PGT_QUEUES*PGT_DESC_WIDTH-1:0] buf_body_head;
  wire [PGT_QUEUES*PGT_DESC_WIDTH-1:0] buf_body_tail;
  wire [               PGT_QUEUES-1:0] buf_dequeue;

  wire [              ENTRY_WIDTH-1:0] buf_enq_entry;
  wire                                 buf_enq_direct;
  wire                                 buf_enq_take;
  wire                                 buf_append;
  wire                                 buf_append_first;
  wire                                 buf_slot_valid;
  wire [           PGT_DESC_WIDTH-1:0] buf_slot;

  wire [               PGT_QUEUES-1:0] buf_refill_request;
  wire [               PGT_QUEUES-1:0] buf_refill_upper;
  wire [               PGT_QUEUES-1:0] buf_refill_pool;
  wire                                 buf_pick;
  reg  [          PGT_QUEUE_WIDTH-1:0] buf_pick_queue;
  reg  [          PGT_QUEUE_WIDTH-1:0] buf_refill_next;
  reg                                  buf_refill;
  reg  [          PGT_QUEUE_WIDTH-1:0] buf_refill_queue;
  wire                                 buf_refill_link;
  wire [           PGT_DESC_WIDTH-1:0] buf_refill_slot;

  reg                                  buf_fill_valid;
  reg  [          PGT_QUEUE_WIDTH-1:0] buf_fill_queue;
  reg                                  buf_fill_link;
  reg  [           PGT_DESC_WIDTH-1:0] buf_fill_slot;
  wire [              ENTRY_WIDTH-1:0] buf_fill_entry;
  wire [           PGT_DESC_WIDTH-1:0] buf_fill_next;

  wire [               PGT_QUEUES-1:0] buf_flush_candidate;
  reg  [          PGT_QUEUE_WIDTH-1:0] buf_flush_pick;
  wire                                 buf_flush_take;

  reg                                  buf_reserved;
  reg  [          PGT_CLASS_WIDTH-1:0] buf_reserved_class;
  reg  [                PGT_PORTS-1:0] buf_reserved_mask;
  reg  [     PGT_CELL_COUNT_WIDTH-1:0] buf_reserved_cells;
  wire [              COUNT_WIDTH-1:0] buf_added_cells;
  wire [              COUNT_WIDTH-1:0] buf_removed_cells;
  wire [              TALLY_WIDTH-1:0] buf_taken_count;
  wire [              TALLY_WIDTH-1:0] buf_given_count;

  genvar q;

  // Find the lowest set bit in two levels of eight, to keep the pick shallow
  function automatic [PGT_QUEUE_WIDTH-1:0] lowest_queue;
    input [PGT_QUEUES-1:0] value;
    integer k;
    reg [7:0] group_any;
    reg [2:0] group;
    reg [7:0] members;
    reg [2:0] member;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        group_any[k] = |value[k*8+:8];
      end
      group = 3'd0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (group_any[k]) begin
          group = k[2:0];
        end
      end
      members = value[group*8+:8];
      member  = 3'd0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (members[k]) begin
          member = k[2:0];
        end
      end
      lowest_queue = {group, member};
    end
  endfunction

  function automatic [TALLY_WIDTH-1:0] count_ones;
    input [PGT_PORTS-1:0] value;
    integer k;
    begin
      count_ones = {TALLY_WIDTH{1'b0}};
      for (k = 0; k < PGT_PORTS; k = k + 1) begin
        count_ones = count_ones + {{(TALLY_WIDTH - 1) {1'b0}}, value[k]};
      end
    end
  endfunction

  // Decide where an enqueue lands
  assign buf_enq_entry = {
    buf_enq_seq_valid, buf_enq_rtag, buf_enq_cells, buf_enq_length, buf_enq_first
  };
  assign buf_enq_direct = !buf_head_valid[buf_enq_queue] && !buf_body_any[buf_enq_queue] &&
      !(buf_fill_valid && (buf_fill_queue == buf_enq_queue));
  assign buf_enq_ready = buf_enq_direct || buf_slot_valid;
  assign buf_enq_take = buf_enq_valid && buf_enq_ready;
  assign buf_append = buf_enq_take && !buf_enq_direct;

  // A refill that takes the last body entry this cycle leaves the body empty
  assign buf_append_first = !buf_body_any[buf_enq_queue] ||
      (buf_refill && (buf_refill_queue == buf_enq_queue) && buf_body_single[buf_enq_queue]);

  // Pick a queue whose head register is empty round robin, one cycle ahead
  // of its RAM read. The queue being read is left out of the pick, and a
  // picked queue still needs its refill in the next cycle, because only a
  // refill clears its request.
  assign buf_refill_upper = buf_refill_request & ({PGT_QUEUES{1'b1}} << buf_refill_next);
  assign buf_refill_pool = (|buf_refill_upper) ? buf_refill_upper : buf_refill_request;
  assign buf_pick = |buf_refill_request;

  always @(*) begin
    buf_pick_queue = lowest_queue(buf_refill_pool);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_refill_next  <= {PGT_QUEUE_WIDTH{1'b0}};
      buf_refill       <= 1'b0;
      buf_refill_queue <= {PGT_QUEUE_WIDTH{1'b0}};
    end else begin
      if (buf_pick) begin
        buf_refill_next <= buf_pick_queue + 1'b1;
      end
      buf_refill       <= buf_pick;
      buf_refill_queue <= buf_pick_queue;
    end
  end

  // Read the picked queue's first body entry
  assign buf_refill_slot = buf_body_head[buf_refill_queue*PGT_DESC_WIDTH+:PGT_DESC_WIDTH];
  assign buf_refill_link = !buf_body_single[buf_refill_queue];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_fill_valid <= 1'b0;
      buf_fill_queue <= {PGT_QUEUE_WIDTH{1'b0}};
      buf_fill_link  <= 1'b0;
      buf_fill_slot  <= {PGT_DESC_WIDTH{1'b0}};
    end else begin
      buf_fill_valid <= buf_refill;
      buf_fill_queue <= buf_refill_queue;
      buf_fill_link  <= buf_refill_link;
      buf_fill_slot  <= buf_refill_slot;
    end
  end

  // Keep the body entries and their links in RAM
  pgt_buf_desc_pool u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_slot_valid(buf_slot_valid),
      .buf_slot      (buf_slot),
      .buf_take      (buf_append),
      .buf_give_valid(buf_fill_valid),
      .buf_give_slot (buf_fill_slot)
  );

  pgt_ram_1r1w #(
      .WIDTH     (ENTRY_WIDTH),
      .DEPTH     (PGT_DESCRIPTORS),
      .ADDR_WIDTH(PGT_DESC_WIDTH)
  ) u_entry (
      .clk          (clk),
      .write_enable (buf_append),
      .write_address(buf_slot),
      .write_data   (buf_enq_entry),
      .read_enable  (buf_refill),
      .read_address (buf_refill_slot),
      .read_data    (buf_fill_entry)
  );

  pgt_ram_1r1w #(
      .WIDTH     (PGT_DESC_WIDTH),
      .DEPTH     (PGT_DESCRIPTORS),
      .ADDR_WIDTH(PGT_DESC_WIDTH)
  ) u_link (
      .clk          (clk),
      .write_enable (buf_append && !buf_append_first),
      .write_address(buf_body_tail[buf_enq_queue*PGT_DESC_WIDTH+:PGT_DESC_WIDTH]),
      .write_data   (buf_slot),
      .read_enable  (buf_refill && buf_refill_link),
      .read_address (buf_refill_slot),
      .read_data    (buf_fill_next)
  );

  // Apply a reservation one cycle late. A commit that reserves stays two
  // cycles in its header step, so the next check always sees the update.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_reserved       <= 1'b0;
      buf_reserved_class <= {PGT_CLASS_WIDTH{1'b0}};
      buf_reserved_mask  <= {PGT_PORTS{1'b0}};
      buf_reserved_cells <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else begin
      buf_reserved       <= buf_reserve_valid && (buf_reserve_mask != {PGT_PORTS{1'b0}});
      buf_reserved_class <= buf_reserve_class;
      buf_reserved_mask  <= buf_reserve_mask;
      buf_reserved_cells <= buf_reserve_cells;
    end
  end

  assign buf_added_cells   = {{(COUNT_WIDTH - PGT_CELL_COUNT_WIDTH) {1'b0}}, buf_reserved_cells};
  assign buf_removed_cells = {{(COUNT_WIDTH - PGT_CELL_COUNT_WIDTH) {1'b0}}, buf_release_cells};

  // Flush the queues of a disabled port, one frame at a time
  generate
    for (q = 0; q < PGT_QUEUES; q = q + 1) begin : g_flush
      assign buf_flush_candidate[q] = buf_head_valid[q] && !buf_port_enable[q/PGT_CLASSES];
    end
  endgenerate

  always @(*) begin
    buf_flush_pick = lowest_queue(buf_flush_candidate);
  end

  assign buf_flush_take = (|buf_flush_candidate) && (!buf_flush_valid || buf_flush_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_flush_valid <= 1'b0;
      buf_flush_queue <= {PGT_QUEUE_WIDTH{1'b0}};
      buf_flush_first <= {PGT_CELL_WIDTH{1'b0}};
      buf_flush_cells <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else if (buf_flush_take) begin
      buf_flush_valid <= 1'b1;
      buf_flush_queue <= buf_flush_pick;
      buf_flush_first <= buf_head_first[buf_flush_pick*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
      buf_flush_cells <= buf_head_cells[buf_flush_pick*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH];
    end else if (buf_flush_ready) begin
      buf_flush_valid <= 1'b0;
    end
  end

  // Per-queue state
  generate
    for (q = 0; q < PGT_QUEUES; q = q + 1) begin : g_queue
      localparam integer PORT = q / PGT_CLASSES;
      localparam integer CLASS = q % PGT_CLASSES;

      reg                       buf_head_ok;
      reg  [   ENTRY_WIDTH-1:0] buf_head_entry;
      reg  [   COUNT_WIDTH-1:0] buf_body_count;
      reg  [PGT_DESC_WIDTH-1:0] buf_first_slot;
      reg  [PGT_DESC_WIDTH-1:0] buf_last_slot;
      reg  [   COUNT_WIDTH-1:0] buf_cells;
      wire                      buf_enq_here;
      wire                      buf_direct;
      wire                      buf_appended;
      wire                      buf_refilled;
      wire                      buf_filled;
      wire                      buf_added;
      wire                      buf_removed;

      assign buf_enq_here = buf_enq_take && (buf_enq_queue == q);
      assign buf_direct = buf_enq_here && buf_enq_direct;
      assign buf_appended = buf_enq_here && !buf_enq_direct;
      assign buf_refilled = buf_refill && (buf_refill_queue == q);
      assign buf_filled = buf_fill_valid && (buf_fill_queue == q);
      assign buf_dequeue[q] = (buf_deq_valid[PORT] &&
          (buf_deq_class[PORT*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH] == CLASS[PGT_CLASS_WIDTH-1:0])) ||
          (buf_flush_take && (buf_flush_pick == q));

      // Head register
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_head_ok <= 1'b0;
        end else if (buf_direct || buf_filled) begin
          buf_head_ok <= 1'b1;
        end else if (buf_dequeue[q]) begin
          buf_head_ok <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (buf_direct) begin
          buf_head_entry <= buf_enq_entry;
        end else if (buf_filled) begin
          buf_head_entry <= buf_fill_entry;
        end
      end

      // Body list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_body_count <= {COUNT_WIDTH{1'b0}};
          buf_first_slot <= {PGT_DESC_WIDTH{1'b0}};
          buf_last_slot  <= {PGT_DESC_WIDTH{1'b0}};
        end else begin
          buf_body_count <= buf_body_count + {{(COUNT_WIDTH - 1) {1'b0}}, buf_appended} -
              {{(COUNT_WIDTH - 1) {1'b0}}, buf_refilled};
          if (buf_appended && buf_append_first) begin
            buf_first_slot <= buf_slot;
          end else if (buf_filled && buf_fill_link) begin
            buf_first_slot <= buf_fill_next;
          end
          if (buf_appended) begin
            buf_last_slot <= buf_slot;
          end
        end
      end

      // Cells held, counted from the commit check to the end of the read
      assign buf_added = buf_reserved && buf_reserved_mask[PORT] &&
          (buf_reserved_class == CLASS[PGT_CLASS_WIDTH-1:0]);
      assign buf_removed = buf_release_valid && (buf_release_queue == q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_cells <= {COUNT_WIDTH{1'b0}};
        end else if (buf_added || buf_removed) begin
          buf_cells <= buf_cells + (buf_added ? buf_added_cells : {COUNT_WIDTH{1'b0}}) -
              (buf_removed ? buf_removed_cells : {COUNT_WIDTH{1'b0}});
        end
      end

      assign buf_refill_request[q] = !buf_head_ok && (|buf_body_count) && !buf_filled && !buf_refilled;
      assign buf_body_any[q] = (buf_body_count != {COUNT_WIDTH{1'b0}});
      assign buf_body_single[q] = (buf_body_count == {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1});
      assign buf_body_head[q*PGT_DESC_WIDTH+:PGT_DESC_WIDTH] = buf_first_slot;
      assign buf_body_tail[q*PGT_DESC_WIDTH+:PGT_DESC_WIDTH] = buf_last_slot;

      assign buf_head_valid[q] = buf_head_ok;
      assign buf_head_first[q*PGT_CELL_WIDTH+:PGT_CELL_WIDTH] = buf_head_entry[PGT_CELL_WIDTH-1:0];
      assign buf_head_length[q*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH] =
          buf_head_entry[PGT_CELL_WIDTH+:PGT_LENGTH_WIDTH];
      assign buf_head_cells[q*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH] =
          buf_head_entry[PGT_CELL_WIDTH+PGT_LENGTH_WIDTH+:PGT_CELL_COUNT_WIDTH];
      assign buf_head_rtag[q] = buf_head_entry[ENTRY_WIDTH-2];
      assign buf_head_seq_valid[q] = buf_head_entry[ENTRY_WIDTH-1];
      assign buf_queue_cells[q*COUNT_WIDTH+:COUNT_WIDTH] = buf_cells;
    end
  endgenerate

  // Count descriptors, taken at the commit check and given back at dequeue
  assign buf_taken_count = count_ones(buf_reserved ? buf_reserved_mask : {PGT_PORTS{1'b0}});
  assign buf_given_count = count_ones(buf_deq_valid) + {{(TALLY_WIDTH - 1) {1'b0}}, buf_flush_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_desc <= PGT_DESCRIPTORS[PGT_DESC_WIDTH:0];
    end else begin
      free_desc <= free_desc - {{(PGT_DESC_WIDTH + 1 - TALLY_WIDTH) {1'b0}}, buf_taken_count} +
          {{(PGT_DESC_WIDTH + 1 - TALLY_WIDTH) {1'b0}}, buf_given_count};
    end
  end

endmodule
