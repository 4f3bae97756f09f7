// Buffer commit pipeline

module pgt_buf_commit (
    clk,
    rst_n,
    cmt_valid,
    cmt_ready,
    cmt_data,
    buf_port_enable,
    buf_abort,
    buf_hold_full,
    buf_hold_taken,
    buf_queue_cells,
    cfg_queue_threshold,
    free_desc,
    buf_reserve_valid,
    buf_reserve_class,
    buf_reserve_mask,
    buf_reserve_cells,
    buf_hdr_valid,
    buf_hdr_addr,
    buf_hdr_data,
    buf_hdr_done,
    buf_op_valid,
    buf_op_ready,
    buf_op_set,
    buf_op_first,
    buf_op_cells,
    buf_op_count,
    buf_enq_valid,
    buf_enq_ready,
    buf_enq_queue,
    buf_enq_first,
    buf_enq_length,
    buf_enq_cells,
    buf_enq_rtag,
    buf_enq_seq_valid,
    evt_drop_queue,
    evt_drop_desc,
    evt_drop_no_port
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire cmt_valid;
  output wire cmt_ready;
  input wire [PGT_CMT_WIDTH-1:0] cmt_data;

  input wire [PGT_PORTS-1:0] buf_port_enable;
  input wire [PGT_PORTS-1:0] buf_abort;
  input wire [PGT_PORTS-1:0] buf_hold_full;
  input wire [PGT_PORTS-1:0] buf_hold_taken;

  input wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] buf_queue_cells;
  input wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] cfg_queue_threshold;
  input wire [PGT_FREE_DESC_WIDTH-1:0] free_desc;

  output wire buf_reserve_valid;
  output wire [PGT_CLASS_WIDTH-1:0] buf_reserve_class;
  output wire [PGT_PORTS-1:0] buf_reserve_mask;
  output wire [PGT_CELL_COUNT_WIDTH-1:0] buf_reserve_cells;

  output wire buf_hdr_valid;
  output wire [PGT_WORD_ADDR_WIDTH-1:0] buf_hdr_addr;
  output wire [PGT_WORD_WIDTH-1:0] buf_hdr_data;
  input wire buf_hdr_done;

  output wire buf_op_valid;
  input wire buf_op_ready;
  output wire buf_op_set;
  output wire [PGT_CELL_WIDTH-1:0] buf_op_first;
  output wire [PGT_CELL_COUNT_WIDTH-1:0] buf_op_cells;
  output wire [PGT_REFCOUNT_WIDTH-1:0] buf_op_count;

  output wire buf_enq_valid;
  input wire buf_enq_ready;
  output wire [PGT_QUEUE_WIDTH-1:0] buf_enq_queue;
  output wire [PGT_CELL_WIDTH-1:0] buf_enq_first;
  output wire [PGT_LENGTH_WIDTH-1:0] buf_enq_length;
  output wire [PGT_CELL_COUNT_WIDTH-1:0] buf_enq_cells;
  output wire buf_enq_rtag;
  output wire buf_enq_seq_valid;

  output reg [PGT_PORTS-1:0] evt_drop_queue;
  output reg [PGT_PORTS-1:0] evt_drop_desc;
  output reg [PGT_PORTS-1:0] evt_drop_no_port;

  localparam integer HDR_WIDTH = PGT_HDR_USED;

  wire [      PGT_PORT_WIDTH-1:0] buf_in_port;
  wire [      PGT_CELL_WIDTH-1:0] buf_in_first;
  wire [PGT_CELL_COUNT_WIDTH-1:0] buf_in_cells;
  wire [    PGT_LENGTH_WIDTH-1:0] buf_in_length;
  wire [    PGT_STATUS_WIDTH-1:0] buf_in_status;
  wire [     PGT_CLASS_WIDTH-1:0] buf_in_class;
  wire [           PGT_PORTS-1:0] buf_in_mask;
  wire [           HDR_WIDTH-1:0] buf_in_header;
  wire                            buf_in_take;

  // Step 1, reduced mask, waiting for the bridge's last word
  reg                             buf_valid_s1;
  reg                             buf_good_s1;
  reg                             buf_wait_s1;
  reg  [      PGT_PORT_WIDTH-1:0] buf_port_s1;
  reg  [      PGT_CELL_WIDTH-1:0] buf_first_s1;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_cells_s1;
  reg  [     PGT_CLASS_WIDTH-1:0] buf_class_s1;
  reg  [           PGT_PORTS-1:0] buf_mask_s1;
  reg  [           HDR_WIDTH-1:0] buf_header_s1;
  wire                            buf_advance_s1;

  // Step 2, threshold checks made as the commit leaves step 1
  wire [           PGT_PORTS-1:0] buf_over;
  wire [           PGT_PORTS-1:0] buf_pass;

  // Step 3, descriptors in the first cycle, then header word and count
  reg                             buf_valid_s2;
  reg                             buf_alloc_s2;
  reg                             buf_good_s2;
  reg  [           PGT_PORTS-1:0] buf_pass_s2;
  wire [           PGT_PORTS-1:0] buf_kept_s2;
  wire [  PGT_REFCOUNT_WIDTH-1:0] buf_kept_count_s2;
  wire                            buf_plenty_s2;
  wire                            buf_alloc_go_s2;
  reg                             buf_set_s2;
  reg                             buf_header_sent_s2;
  reg                             buf_header_written_s2;
  reg                             buf_op_done_s2;
  reg  [      PGT_CELL_WIDTH-1:0] buf_first_s2;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_cells_s2;
  reg  [     PGT_CLASS_WIDTH-1:0] buf_class_s2;
  reg  [           PGT_PORTS-1:0] buf_mask_s2;
  reg  [  PGT_REFCOUNT_WIDTH-1:0] buf_count_s2;
  reg  [           HDR_WIDTH-1:0] buf_header_s2;
  wire                            buf_op_take;
  wire                            buf_done_s2;
  wire                            buf_advance_s2;

  // Step 4, one replica per cycle
  reg                             buf_valid_s3;
  reg  [      PGT_CELL_WIDTH-1:0] buf_first_s3;
  reg  [PGT_CELL_COUNT_WIDTH-1:0] buf_cells_s3;
  reg  [     PGT_CLASS_WIDTH-1:0] buf_class_s3;
  reg  [           PGT_PORTS-1:0] buf_mask_s3;
  reg  [    PGT_LENGTH_WIDTH-1:0] buf_length_s3;
  reg                             buf_rtag_s3;
  reg                             buf_seq_valid_s3;
  reg  [      PGT_PORT_WIDTH-1:0] buf_replica_port;
  wire [           PGT_PORTS-1:0] buf_replica_bit;
  wire [           PGT_PORTS-1:0] buf_mask_left_s3;

  // Unpack the commit record
  assign buf_in_port = cmt_data[PGT_CMT_PORT_LSB+:PGT_PORT_WIDTH];
  assign buf_in_first = cmt_data[PGT_CMT_FIRST_LSB+:PGT_CELL_WIDTH];
  assign buf_in_cells = cmt_data[PGT_CMT_CELLS_LSB+:PGT_CELL_COUNT_WIDTH];
  assign buf_in_length = cmt_data[PGT_CMT_LEN_LSB+:PGT_LENGTH_WIDTH];
  assign buf_in_status = cmt_data[PGT_CMT_STATUS_LSB+:PGT_STATUS_WIDTH];
  assign buf_in_class = cmt_data[PGT_CMT_CLASS_LSB+:PGT_CLASS_WIDTH];
  assign buf_in_mask = cmt_data[PGT_CMT_MASK_LSB+:PGT_PORTS];

  // Build the header word
  assign buf_in_header[PGT_HDR_TS_LSB+:PGT_TIME_WIDTH] = {
    {(PGT_TIME_WIDTH - PGT_NS_WIDTH) {1'b0}}, cmt_data[PGT_CMT_NS_LSB+:PGT_NS_WIDTH]
  };
  assign buf_in_header[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH] = buf_in_length;
  assign buf_in_header[PGT_HDR_SEQ_LSB+:PGT_SEQ_WIDTH] = cmt_data[PGT_CMT_SEQ_LSB+:PGT_SEQ_WIDTH];
  assign buf_in_header[PGT_HDR_SEQ_VALID] = cmt_data[PGT_CMT_SEQ_VALID];
  assign buf_in_header[PGT_HDR_RTAG] = cmt_data[PGT_CMT_RTAG];
  assign buf_in_header[PGT_HDR_VLAN] = cmt_data[PGT_CMT_VLAN];
  assign buf_in_header[PGT_HDR_STREAM_HIT] = cmt_data[PGT_CMT_STREAM_HIT];
  assign buf_in_header[PGT_HDR_HANDLE_LSB+:PGT_STREAM_WIDTH] =
      cmt_data[PGT_CMT_HANDLE_LSB+:PGT_STREAM_WIDTH];
  assign buf_in_header[PGT_HDR_PORT_LSB+:PGT_PORT_WIDTH] = buf_in_port;
  assign buf_in_header[PGT_HDR_CLASS_LSB+:PGT_CLASS_WIDTH] = buf_in_class;

  // Take a commit and reduce its mask
  assign cmt_ready = !buf_valid_s1 || buf_advance_s1;
  assign buf_in_take = cmt_valid && cmt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_s1 <= 1'b0;
      buf_good_s1  <= 1'b0;
      buf_wait_s1  <= 1'b0;
    end else if (buf_in_take) begin
      buf_valid_s1 <= 1'b1;
      buf_good_s1  <= (buf_in_status == PGT_STATUS_OK) &&
          (buf_in_cells != {PGT_CELL_COUNT_WIDTH{1'b0}});
      buf_wait_s1 <= buf_hold_full[buf_in_port] && !buf_hold_taken[buf_in_port];
    end else begin
      if (buf_advance_s1) begin
        buf_valid_s1 <= 1'b0;
      end
      if (buf_hold_taken[buf_port_s1]) begin
        buf_wait_s1 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_in_take) begin
      buf_port_s1 <= buf_in_port;
      buf_first_s1 <= buf_in_first;
      buf_cells_s1 <= buf_in_cells;
      buf_class_s1 <= buf_in_class;
      buf_mask_s1   <= buf_in_mask & ~({{(PGT_PORTS - 1) {1'b0}}, 1'b1} << buf_in_port) &
          buf_port_enable & ~buf_abort;
      buf_header_s1 <= buf_in_header;
    end
  end

  // A word still held for this bridge may belong to the frame, so the
  // commit waits until the write arbiter has taken it.
  assign buf_advance_s1 = buf_valid_s1 && !buf_wait_s1 && (!buf_valid_s2 || buf_advance_s2);

  // Check every replica against its threshold
  genvar p;
  generate
    for (p = 0; p < PGT_PORTS; p = p + 1) begin : g_check
      wire [PGT_QUEUE_WIDTH-1:0] buf_queue;
      wire [PGT_QUEUE_CELLS_WIDTH-1:0] buf_used;

      assign buf_queue = {p[PGT_PORT_WIDTH-1:0], buf_class_s1};
      assign buf_used = buf_queue_cells[buf_queue*PGT_QUEUE_CELLS_WIDTH+:PGT_QUEUE_CELLS_WIDTH] +
          {{(PGT_QUEUE_CELLS_WIDTH - PGT_CELL_COUNT_WIDTH) {1'b0}}, buf_cells_s1};
      assign buf_over[p] = buf_used >
          cfg_queue_threshold[buf_queue*PGT_QUEUE_CELLS_WIDTH+:PGT_QUEUE_CELLS_WIDTH];
    end
  endgenerate

  // Hand descriptors to passing replicas in port order
  function automatic [PGT_REFCOUNT_WIDTH-1:0] count_ones;
    input [PGT_PORTS-1:0] value;
    integer k;
    begin
      count_ones = {PGT_REFCOUNT_WIDTH{1'b0}};
      for (k = 0; k < PGT_PORTS; k = k + 1) begin
        count_ones = count_ones + {{(PGT_REFCOUNT_WIDTH - 1) {1'b0}}, value[k]};
      end
    end
  endfunction

  assign buf_pass = buf_mask_s1 & ~buf_over;

  // Hand out descriptors in the cycle after the check, which keeps the
  // threshold compare and the descriptor count in separate cycles. The
  // reservation then lands in the queue counts two cycles later, and the
  // next check comes at least three cycles after this one, because a commit
  // that reserves waits at least two more cycles for its header write.
  assign buf_plenty_s2 = |free_desc[PGT_DESC_WIDTH:PGT_REFCOUNT_WIDTH];

  generate
    for (p = 0; p < PGT_PORTS; p = p + 1) begin : g_desc
      wire [PGT_REFCOUNT_WIDTH-1:0] buf_ahead;

      assign buf_ahead = count_ones(buf_pass_s2 & ~({PGT_PORTS{1'b1}} << p));
      assign buf_kept_s2[p] = buf_good_s2 && buf_pass_s2[p] && (buf_plenty_s2 ||
          (buf_ahead < free_desc[PGT_REFCOUNT_WIDTH-1:0]));
    end
  endgenerate

  // The ingress port is never in the mask, so seven replicas fit the count
  assign buf_kept_count_s2 = count_ones(buf_kept_s2);
  assign buf_alloc_go_s2   = buf_valid_s2 && buf_alloc_s2;

  // Reserve cells and descriptors for the kept replicas
  assign buf_reserve_valid = buf_alloc_go_s2 && buf_good_s2;
  assign buf_reserve_class = buf_class_s2;
  assign buf_reserve_mask  = buf_kept_s2;
  assign buf_reserve_cells = buf_cells_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop_queue   <= {PGT_PORTS{1'b0}};
      evt_drop_no_port <= {PGT_PORTS{1'b0}};
    end else if (buf_advance_s1 && buf_good_s1) begin
      evt_drop_queue   <= buf_mask_s1 & buf_over;
      evt_drop_no_port <= {{(PGT_PORTS - 1) {1'b0}}, !(|buf_mask_s1)} << buf_port_s1;
    end else begin
      evt_drop_queue   <= {PGT_PORTS{1'b0}};
      evt_drop_no_port <= {PGT_PORTS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop_desc <= {PGT_PORTS{1'b0}};
    end else if (buf_alloc_go_s2 && buf_good_s2) begin
      evt_drop_desc <= buf_pass_s2 & ~buf_kept_s2;
    end else begin
      evt_drop_desc <= {PGT_PORTS{1'b0}};
    end
  end

  // Write the header and set the count, or free a dead frame
  assign buf_hdr_valid = buf_valid_s2 && !buf_alloc_s2 && buf_set_s2 && !buf_header_sent_s2;
  assign buf_hdr_addr = {buf_first_s2, {PGT_CELL_WORD_WIDTH{1'b0}}};
  assign buf_hdr_data = {{(PGT_WORD_WIDTH - HDR_WIDTH) {1'b0}}, buf_header_s2};

  assign buf_op_valid = buf_valid_s2 && !buf_alloc_s2 && !buf_op_done_s2;
  assign buf_op_set = buf_set_s2;
  assign buf_op_first = buf_first_s2;
  assign buf_op_cells = buf_cells_s2;
  assign buf_op_count = buf_count_s2;
  assign buf_op_take = buf_op_valid && buf_op_ready;

  assign buf_done_s2 = buf_valid_s2 && !buf_alloc_s2 && (buf_op_done_s2 || buf_op_take) &&
      (!buf_set_s2 || buf_header_written_s2 || buf_hdr_done);
  assign buf_advance_s2 = buf_done_s2 && (!buf_set_s2 || !buf_valid_s3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_s2          <= 1'b0;
      buf_alloc_s2          <= 1'b0;
      buf_good_s2           <= 1'b0;
      buf_set_s2            <= 1'b0;
      buf_header_sent_s2    <= 1'b0;
      buf_header_written_s2 <= 1'b0;
      buf_op_done_s2        <= 1'b0;
    end else if (buf_advance_s1 && (|buf_cells_s1)) begin
      buf_valid_s2          <= 1'b1;
      buf_alloc_s2          <= 1'b1;
      buf_good_s2           <= buf_good_s1;
      buf_set_s2            <= 1'b0;
      buf_header_sent_s2    <= 1'b0;
      buf_header_written_s2 <= 1'b0;
      buf_op_done_s2        <= 1'b0;
    end else begin
      if (buf_advance_s2) begin
        buf_valid_s2 <= 1'b0;
      end
      if (buf_alloc_go_s2) begin
        buf_alloc_s2 <= 1'b0;
        buf_set_s2   <= buf_kept_s2 != {PGT_PORTS{1'b0}};
      end
      if (buf_hdr_valid) begin
        buf_header_sent_s2 <= 1'b1;
      end
      if (buf_hdr_done) begin
        buf_header_written_s2 <= 1'b1;
      end
      if (buf_op_take) begin
        buf_op_done_s2 <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_advance_s1) begin
      buf_first_s2  <= buf_first_s1;
      buf_cells_s2  <= buf_cells_s1;
      buf_class_s2  <= buf_class_s1;
      buf_pass_s2   <= buf_good_s1 ? buf_pass : {PGT_PORTS{1'b0}};
      buf_header_s2 <= buf_header_s1;
    end
    if (buf_alloc_go_s2) begin
      buf_mask_s2  <= buf_kept_s2;
      buf_count_s2 <= buf_kept_count_s2;
    end
  end

  // Enqueue the replicas in port order once the header is in its bank
  function automatic [PGT_PORT_WIDTH-1:0] lowest_port;
    input [PGT_PORTS-1:0] value;
    integer k;
    begin
      lowest_port = {PGT_PORT_WIDTH{1'b0}};
      for (k = PGT_PORTS - 1; k >= 0; k = k - 1) begin
        if (value[k]) begin
          lowest_port = k[PGT_PORT_WIDTH-1:0];
        end
      end
    end
  endfunction

  always @(*) begin
    buf_replica_port = lowest_port(buf_mask_s3);
  end

  assign buf_enq_valid     = buf_valid_s3;
  assign buf_enq_queue     = {buf_replica_port, buf_class_s3};
  assign buf_enq_first     = buf_first_s3;
  assign buf_enq_length    = buf_length_s3;
  assign buf_enq_cells     = buf_cells_s3;
  assign buf_enq_rtag      = buf_rtag_s3;
  assign buf_enq_seq_valid = buf_seq_valid_s3;

  assign buf_replica_bit   = {{(PGT_PORTS - 1) {1'b0}}, buf_enq_ready} << buf_replica_port;
  assign buf_mask_left_s3  = buf_mask_s3 & ~buf_replica_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_s3 <= 1'b0;
      buf_mask_s3  <= {PGT_PORTS{1'b0}};
    end else if (buf_advance_s2 && buf_set_s2) begin
      buf_valid_s3 <= 1'b1;
      buf_mask_s3  <= buf_mask_s2;
    end else if (buf_valid_s3) begin
      buf_valid_s3 <= (buf_mask_left_s3 != {PGT_PORTS{1'b0}});
      buf_mask_s3  <= buf_mask_left_s3;
    end
  end

  always @(posedge clk) begin
    if (buf_advance_s2 && buf_set_s2) begin
      buf_first_s3     <= buf_first_s2;
      buf_cells_s3     <= buf_cells_s2;
      buf_class_s3     <= buf_class_s2;
      buf_length_s3    <= buf_header_s2[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH];
      buf_rtag_s3      <= buf_header_s2[PGT_HDR_RTAG];
      buf_seq_valid_s3 <= buf_header_s2[PGT_HDR_SEQ_VALID];
    end
  end

endmodule
