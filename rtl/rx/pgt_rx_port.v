// Receive bridge port side

module pgt_rx_port (
    rx_clk,
    core_rst_n,
    port_rst_n,
    rx_valid,
    rx_data,
    rx_keep,
    rx_last,
    rx_error,
    port_enable,
    port_time,
    fifo_wr_valid,
    fifo_wr_ready,
    fifo_wr_used,
    fifo_wr_header,
    fifo_wr_last,
    fifo_wr_error,
    fifo_wr_truncated,
    fifo_wr_count,
    fifo_wr_data
);

  parameter integer DATA_WIDTH = 8;
  parameter integer DEPTH_LOG2 = 4;

  `include "pgt_defs.vh"

  localparam integer KEEP_WIDTH = DATA_WIDTH / 8;
  localparam integer BEATS = PGT_WORD_WIDTH / DATA_WIDTH;
  localparam integer BEAT_INDEX_WIDTH = $clog2(BEATS);
  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer USED_WIDTH = DEPTH_LOG2 + 2;
  localparam integer DROP_COUNT_WIDTH = 8;
  localparam integer BEAT_END_INT = BEATS - 1;
  localparam [BEAT_INDEX_WIDTH-1:0] BEAT_ONE = 1;
  localparam [BEAT_INDEX_WIDTH-1:0] BEAT_END = BEAT_END_INT[BEAT_INDEX_WIDTH-1:0];
  localparam [PGT_WORD_BYTE_WIDTH-1:0] BEAT_BYTES = KEEP_WIDTH[PGT_WORD_BYTE_WIDTH-1:0];
  localparam [USED_WIDTH-1:0] FIFO_SLOTS = DEPTH[USED_WIDTH-1:0];

  // Pending entry layout
  localparam integer ENTRY_DATA_LSB = 0;
  localparam integer ENTRY_COUNT_LSB = PGT_WORD_WIDTH;
  localparam integer ENTRY_TRUNCATED = ENTRY_COUNT_LSB + PGT_WORD_BYTE_WIDTH;
  localparam integer ENTRY_ERROR = ENTRY_TRUNCATED + 1;
  localparam integer ENTRY_LAST = ENTRY_ERROR + 1;
  localparam integer ENTRY_HEADER = ENTRY_LAST + 1;
  localparam integer ENTRY_WIDTH = ENTRY_HEADER + 1;

  input wire rx_clk;
  input wire core_rst_n;

  // port_rst_n is also read as data, on purpose, so that a frame starting
  // while the port side is in reset is neither taken nor marked as taken
  /* verilator lint_off SYNCASYNCNET */
  input wire port_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire rx_valid;
  input wire [DATA_WIDTH-1:0] rx_data;
  input wire [KEEP_WIDTH-1:0] rx_keep;
  input wire rx_last;
  input wire rx_error;
  input wire port_enable;
  // Waived: a header keeps the nanoseconds of the stamp alone, because the core
  // carries no more of it
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PGT_TIME_WIDTH-1:0] port_time;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire fifo_wr_valid;
  input wire fifo_wr_ready;
  input wire [DEPTH_LOG2:0] fifo_wr_used;
  output wire fifo_wr_header;
  output wire fifo_wr_last;
  output wire fifo_wr_error;
  output wire fifo_wr_truncated;
  output wire [PGT_WORD_BYTE_WIDTH-1:0] fifo_wr_count;
  output wire [PGT_WORD_WIDTH-1:0] fifo_wr_data;

  reg                               client_in_frame;
  wire                              client_in_frame_next;
  reg                               client_taken;
  reg                               client_unknown;
  reg                               port_alive;
  wire                              missed_start;
  reg                               take_frame;
  wire                              take_frame_next;
  reg                               frame_open;
  wire                              reset_cut;
  reg     [   BEAT_INDEX_WIDTH-1:0] beat_index;
  reg     [     PGT_WORD_WIDTH-1:0] word_data;
  reg                               frame_error;
  reg     [   DROP_COUNT_WIDTH-1:0] drop_count;
  reg     [                    1:0] pend_count;
  reg     [        ENTRY_WIDTH-1:0] pend_head;
  reg     [        ENTRY_WIDTH-1:0] pend_tail;

  reg     [         DATA_WIDTH-1:0] beat_data;
  reg     [PGT_WORD_BYTE_WIDTH-1:0] beat_last_byte;
  wire    [PGT_WORD_BYTE_WIDTH-1:0] beat_position;
  integer                           lane;

  wire                              frame_start;
  wire                              write_now;
  wire    [         USED_WIDTH-1:0] fifo_fill;
  wire                              fifo_one;
  wire                              fifo_two;
  wire                              queue_one;
  wire                              queue_two;
  wire                              room_one;
  wire                              room_word;
  wire                              room_start;
  wire                              error_now;
  wire                              cut_disable;
  wire                              start_take;
  wire                              start_drop;
  wire                              beat_store;
  wire                              word_done;
  wire                              word_close;
  wire                              word_open;
  wire                              word_cut;
  wire                              close_lost;
  wire                              emit_marker;
  wire    [PGT_WORD_BYTE_WIDTH-1:0] word_last_byte;
  wire    [     PGT_WORD_WIDTH-1:0] word_next;
  wire    [        ENTRY_WIDTH-1:0] header_entry;
  wire    [        ENTRY_WIDTH-1:0] word_entry;
  wire    [        ENTRY_WIDTH-1:0] cut_entry;
  wire    [        ENTRY_WIDTH-1:0] marker_entry;
  reg     [        ENTRY_WIDTH-1:0] new_first;
  reg     [        ENTRY_WIDTH-1:0] new_second;
  reg     [                    1:0] new_count;
  wire    [                    1:0] pend_left;

  // Follow the client framing through port resets
  //
  // These flops are reset by the core reset alone, so a frame still running
  // when a port reset ends is recognised and dropped, while a frame that starts
  // in the first cycle after it is taken. An idle cycle during a port reset,
  // or while the framing is unknown after a core reset, ends a frame that the
  // client abandoned without a last beat.
  assign frame_start = rx_valid & ~client_in_frame;
  assign client_in_frame_next = rx_valid ? ~rx_last :
      (client_in_frame & ~client_unknown & port_alive);

  always @(posedge rx_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      client_in_frame <= 1'b1;
      client_taken    <= 1'b0;
      client_unknown  <= 1'b1;
    end else begin
      client_in_frame <= client_in_frame_next;

      if (!rx_valid || rx_last) begin
        client_unknown <= 1'b0;
      end

      if ((start_take || start_drop) && port_rst_n) begin
        client_taken <= ~rx_last;
      end else begin
        client_taken <= client_taken & client_in_frame_next;
      end
    end
  end

  // Count a frame whose start was missed during a port reset. A frame whose
  // start was seen, taken or dropped, is already counted once.
  always @(posedge rx_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      port_alive <= 1'b0;
    end else begin
      port_alive <= 1'b1;
    end
  end

  assign missed_start = ~port_alive & client_in_frame & ~client_taken & ~client_unknown &
      port_enable;

  // Mask the beat and find its last byte
  always @(*) begin
    beat_last_byte = {PGT_WORD_BYTE_WIDTH{1'b1}};
    for (lane = 0; lane < KEEP_WIDTH; lane = lane + 1) begin
      beat_data[lane*8+:8] = rx_keep[lane] ? rx_data[lane*8+:8] : 8'h00;
      beat_last_byte       = beat_last_byte + {{(PGT_WORD_BYTE_WIDTH - 1) {1'b0}}, rx_keep[lane]};
    end
  end

  generate
    if (BEAT_INDEX_WIDTH < PGT_WORD_BYTE_WIDTH) begin : g_narrow_index
      assign beat_position = {{(PGT_WORD_BYTE_WIDTH - BEAT_INDEX_WIDTH) {1'b0}}, beat_index} *
          BEAT_BYTES;
    end else begin : g_byte_index
      assign beat_position = beat_index;
    end
  endgenerate

  assign word_last_byte = beat_position + beat_last_byte;

  // Place the beat in the word, clearing it on the first beat
  assign word_next = ((beat_index == {BEAT_INDEX_WIDTH{1'b0}}) ? {PGT_WORD_WIDTH{1'b0}} : word_data) |
      ({{(PGT_WORD_WIDTH - DATA_WIDTH) {1'b0}}, beat_data} << (beat_index * DATA_WIDTH));

  // Count FIFO space, with entries still pending here
  assign write_now = (pend_count != 2'd0) & fifo_wr_ready;
  assign fifo_fill = {1'b0, fifo_wr_used} + {{(USED_WIDTH - 2) {1'b0}}, pend_count};
  assign pend_left = pend_count - {1'b0, write_now};
  assign fifo_one = fifo_fill < FIFO_SLOTS;
  assign fifo_two = fifo_fill + 1'b1 < FIFO_SLOTS;
  assign queue_one = pend_left != 2'd2;
  assign queue_two = pend_left == 2'd0;
  assign room_one = fifo_one & queue_one;
  assign room_word = fifo_two & queue_one;
  assign room_start = fifo_two & (rx_last ? queue_two : queue_one);

  // Decide what the beat does
  //
  // A frame is taken only with room for its header and one closing entry, and
  // an open word is written only if one slot stays free after it. The closing
  // entry of a taken frame therefore always finds a slot.
  assign cut_disable = take_frame & ~port_enable;
  assign start_take = frame_start & port_rst_n & port_enable &
      (drop_count == {DROP_COUNT_WIDTH{1'b0}}) & room_start;
  assign start_drop = frame_start & port_enable & ~start_take;
  assign beat_store = rx_valid & (start_take | (take_frame & ~cut_disable));
  assign word_done = beat_store & (rx_last | (beat_index == BEAT_END));
  assign word_close = word_done & rx_last;
  assign word_open = word_done & ~rx_last;
  assign word_cut = word_open & ~room_word;
  assign error_now = (~start_take & frame_error) | rx_error;
  assign close_lost = (word_close | word_cut | cut_disable) & ~start_take & ~room_one;
  assign emit_marker = ~take_frame & ~start_take & ~reset_cut &
      (drop_count != {DROP_COUNT_WIDTH{1'b0}}) & room_one;

  // Close a frame that a port reset cut while it was being taken. The core
  // side may never see a reset shorter than a core cycle, so the cut entry
  // follows the frame's last entry into the FIFO. A frame that starts in the
  // same cycle closes the cut one at the core side with its header instead.
  assign reset_cut = frame_open & ~take_frame & ~start_take & port_rst_n;

  // Build the entries
  assign header_entry = {
    1'b1,
    1'b0,
    1'b0,
    1'b0,
    {PGT_WORD_BYTE_WIDTH{1'b0}},
    {(PGT_WORD_WIDTH - PGT_NS_WIDTH) {1'b0}},
    port_time[PGT_NS_WIDTH-1:0]
  };
  assign word_entry = {1'b0, rx_last, error_now, 1'b0, word_last_byte, word_next};
  assign cut_entry = {1'b0, 1'b1, 1'b0, 1'b1, {(PGT_WORD_BYTE_WIDTH + PGT_WORD_WIDTH) {1'b0}}};
  assign marker_entry = {1'b1, 1'b1, 1'b0, 1'b1, {(PGT_WORD_BYTE_WIDTH + PGT_WORD_WIDTH) {1'b0}}};

  // Select this cycle's new entries in order
  always @(*) begin
    new_first  = header_entry;
    new_second = word_entry;
    new_count  = 2'd0;
    if (cut_disable) begin
      new_first = cut_entry;
      new_count = {1'b0, room_one};
    end else if (start_take) begin
      new_count = word_done ? 2'd2 : 2'd1;
    end else if (word_cut) begin
      new_first = cut_entry;
      new_count = {1'b0, room_one};
    end else if (word_close) begin
      new_first = word_entry;
      new_count = {1'b0, room_one};
    end else if (word_open) begin
      new_first = word_entry;
      new_count = 2'd1;
    end else if (reset_cut) begin
      new_first = cut_entry;
      new_count = {1'b0, room_one};
    end else if (emit_marker) begin
      new_first = marker_entry;
      new_count = 2'd1;
    end
  end

  // Assemble words of the frame being taken
  assign take_frame_next = (cut_disable | word_cut | close_lost) ? 1'b0 :
      (start_take ? ~rx_last : (take_frame & ~word_close));

  always @(posedge rx_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      take_frame  <= 1'b0;
      beat_index  <= {BEAT_INDEX_WIDTH{1'b0}};
      word_data   <= {PGT_WORD_WIDTH{1'b0}};
      frame_error <= 1'b0;
    end else begin
      take_frame <= take_frame_next;

      if (beat_store) begin
        frame_error <= error_now;
      end

      if (cut_disable || ~take_frame) begin
        beat_index <= (start_take && !rx_last) ? BEAT_ONE : {BEAT_INDEX_WIDTH{1'b0}};
      end else if (beat_store) begin
        beat_index <= word_done ? {BEAT_INDEX_WIDTH{1'b0}} : beat_index + 1'b1;
      end

      if (beat_store) begin
        word_data <= word_next;
      end
    end
  end

  // Keep the taken frame's state through a port reset, until its cut entry
  // is queued
  always @(posedge rx_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_open <= 1'b0;
    end else if (port_rst_n) begin
      frame_open <= take_frame_next | (reset_cut & ~room_one);
    end
  end

  // Count frames dropped whole, to be marked later
  always @(posedge rx_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      drop_count <= {DROP_COUNT_WIDTH{1'b0}};
    end else if ((start_drop || missed_start) && !emit_marker) begin
      if (drop_count != {DROP_COUNT_WIDTH{1'b1}}) begin
        drop_count <= drop_count + 1'b1;
      end
    end else if (emit_marker && !start_drop && !missed_start) begin
      drop_count <= drop_count - 1'b1;
    end
  end

  // Queue entries for the FIFO, at most two at a time
  //
  // The queue is reset by the core reset alone and keeps writing through a
  // port reset. A header queued just before the reset still reaches the core,
  // which then counts its frame as cut.
  always @(posedge rx_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pend_count <= 2'd0;
      pend_head  <= {ENTRY_WIDTH{1'b0}};
      pend_tail  <= {ENTRY_WIDTH{1'b0}};
    end else begin
      pend_count <= pend_left + new_count;
      case (pend_left)
        2'd0: begin
          pend_head <= new_first;
          pend_tail <= new_second;
        end
        2'd1: begin
          if (write_now) begin
            pend_head <= pend_tail;
          end
          pend_tail <= new_first;
        end
        default: begin
        end
      endcase
    end
  end

  assign fifo_wr_valid     = pend_count != 2'd0;
  assign fifo_wr_header    = pend_head[ENTRY_HEADER];
  assign fifo_wr_last      = pend_head[ENTRY_LAST];
  assign fifo_wr_error     = pend_head[ENTRY_ERROR];
  assign fifo_wr_truncated = pend_head[ENTRY_TRUNCATED];
  assign fifo_wr_count     = pend_head[ENTRY_COUNT_LSB+:PGT_WORD_BYTE_WIDTH];
  assign fifo_wr_data      = pend_head[ENTRY_DATA_LSB+:PGT_WORD_WIDTH];

endmodule
