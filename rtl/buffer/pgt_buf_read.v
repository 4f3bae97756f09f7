// Buffer read engine

module pgt_buf_read (
    clk,
    rst_n,
    buf_port_enable,
    buf_abort,
    txb_abort,
    buf_room,
    egr_start_valid,
    egr_start_ready,
    egr_start_class,
    egr_start_path,
    egr_start_timed,
    egr_start_release,
    ctx_busy,
    ctx_timed,
    buf_head_valid,
    buf_head_first,
    buf_head_length,
    buf_head_cells,
    buf_deq_valid,
    buf_deq_class,
    buf_pick_valid,
    buf_pick_bank,
    buf_pick_wins,
    buf_grant_valid,
    buf_grant_bank,
    buf_grant_denied,
    buf_bank_read_valid,
    buf_bank_read_bank,
    buf_bank_read_address,
    buf_bank_read_data,
    buf_link_read_enable,
    buf_link_read_address,
    buf_link_read_data,
    buf_read_release_valid,
    buf_read_release_queue,
    buf_read_release_first,
    buf_read_release_cells,
    buf_abort_release_valid,
    buf_abort_release_ready,
    buf_abort_release_queue,
    buf_abort_release_first,
    buf_abort_release_cells,
    txw_credit,
    txw_valid,
    txw_path,
    txw_first,
    txw_last,
    txw_data,
    txw_timed,
    txw_release,
    evt_tx_frame
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [PGT_PORTS-1:0] buf_port_enable;
  input wire [PGT_PORTS-1:0] buf_abort;
  input wire [PGT_PORTS-1:0] txb_abort;
  input wire buf_room;

  input wire [PGT_PORTS-1:0] egr_start_valid;
  output wire [PGT_PORTS-1:0] egr_start_ready;
  input wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] egr_start_class;
  input wire [PGT_PORTS-1:0] egr_start_path;
  input wire [PGT_PORTS-1:0] egr_start_timed;
  input wire [PGT_PORTS*PGT_RELEASE_FULL_WIDTH-1:0] egr_start_release;
  output wire [PGT_PORTS*PGT_PATHS-1:0] ctx_busy;
  output wire [PGT_PORTS*PGT_PATHS-1:0] ctx_timed;

  input wire [PGT_QUEUES-1:0] buf_head_valid;
  input wire [PGT_QUEUES*PGT_CELL_WIDTH-1:0] buf_head_first;
  input wire [PGT_QUEUES*PGT_LENGTH_WIDTH-1:0] buf_head_length;
  input wire [PGT_QUEUES*PGT_CELL_COUNT_WIDTH-1:0] buf_head_cells;

  output wire [PGT_PORTS-1:0] buf_deq_valid;
  output wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] buf_deq_class;

  input wire buf_pick_valid;
  input wire [PGT_BANK_WIDTH-1:0] buf_pick_bank;
  input wire buf_pick_wins;
  output wire buf_grant_valid;
  output wire [PGT_BANK_WIDTH-1:0] buf_grant_bank;
  output wire buf_grant_denied;

  output reg buf_bank_read_valid;
  output reg [PGT_BANK_WIDTH-1:0] buf_bank_read_bank;
  output reg [PGT_BANK_ADDR_WIDTH-1:0] buf_bank_read_address;
  input wire [PGT_WORD_WIDTH-1:0] buf_bank_read_data;

  output wire buf_link_read_enable;
  output wire [PGT_CELL_WIDTH-1:0] buf_link_read_address;
  input wire [PGT_CELL_WIDTH-1:0] buf_link_read_data;

  output reg buf_read_release_valid;
  output reg [PGT_QUEUE_WIDTH-1:0] buf_read_release_queue;
  output reg [PGT_CELL_WIDTH-1:0] buf_read_release_first;
  output reg [PGT_CELL_COUNT_WIDTH-1:0] buf_read_release_cells;

  output reg buf_abort_release_valid;
  input wire buf_abort_release_ready;
  output reg [PGT_QUEUE_WIDTH-1:0] buf_abort_release_queue;
  output reg [PGT_CELL_WIDTH-1:0] buf_abort_release_first;
  output reg [PGT_CELL_COUNT_WIDTH-1:0] buf_abort_release_cells;

  input wire [PGT_PORTS*PGT_PATHS-1:0] txw_credit;

  output wire [PGT_PORTS-1:0] txw_valid;
  output wire txw_path;
  output wire txw_first;
  output wire txw_last;
  output reg [PGT_WORD_WIDTH-1:0] txw_data;
  output reg txw_timed;
  output reg [PGT_RELEASE_FULL_WIDTH-1:0] txw_release;
  output reg [PGT_PORTS*PGT_PATHS-1:0] evt_tx_frame;

  localparam integer LEFT_WIDTH = 7;
  localparam integer LEAD_WIDTH = 2;

  // A path is behind its low mark while its transmit FIFO, counting words
  // still in flight, holds fewer words than a frame start preloads there
  localparam integer LOW_MARK_XG = 12;
  localparam integer LOW_MARK_GE = 2;
  localparam [PGT_CONTEXTS-1:0] EXPRESS = {(PGT_CONTEXTS / 2) {2'b01}};

  wire [                       PGT_CONTEXTS-1:0] buf_busy;
  wire [       PGT_CONTEXTS*PGT_CLASS_WIDTH-1:0] buf_ctx_class;
  wire [        PGT_CONTEXTS*PGT_CELL_WIDTH-1:0] buf_ctx_first;
  wire [  PGT_CONTEXTS*PGT_CELL_COUNT_WIDTH-1:0] buf_ctx_cells;
  wire [        PGT_CONTEXTS*PGT_CELL_WIDTH-1:0] buf_ctx_cell;
  wire [   PGT_CONTEXTS*PGT_CELL_WORD_WIDTH-1:0] buf_ctx_word;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_last;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_timed;
  wire [PGT_CONTEXTS*PGT_RELEASE_FULL_WIDTH-1:0] buf_ctx_release;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_linked;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_opening;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_leading;
  wire [                       PGT_CONTEXTS-1:0] buf_ctx_starving;
  wire [                       PGT_CONTEXTS-1:0] buf_base;
  wire [                       PGT_CONTEXTS-1:0] buf_blocked;
  wire [                       PGT_CONTEXTS-1:0] buf_eligible;
  wire [                       PGT_CONTEXTS-1:0] buf_level_opening;
  wire [                       PGT_CONTEXTS-1:0] buf_level_starving;
  wire [                       PGT_CONTEXTS-1:0] buf_level_express;
  wire [                       PGT_CONTEXTS-1:0] buf_loaded;
  wire [                       PGT_CONTEXTS-1:0] buf_ended;
  reg  [                       PGT_CONTEXTS-1:0] buf_chosen;
  reg  [                  PGT_CONTEXT_WIDTH-1:0] buf_rr_next;
  wire [                  PGT_CONTEXT_WIDTH-1:0] buf_grant_index;
  wire [                  PGT_CONTEXT_WIDTH-1:0] buf_abort_pick;
  wire                                           buf_abort_take;

  reg                                            buf_valid_s1;
  reg  [                  PGT_CONTEXT_WIDTH-1:0] buf_ctx_s1;
  reg                                            buf_first_s1;
  reg                                            buf_last_s1;
  reg                                            buf_link_s1;
  reg  [                     PGT_CELL_WIDTH-1:0] buf_cell_s1;
  reg                                            buf_valid_s2;
  reg  [                  PGT_CONTEXT_WIDTH-1:0] buf_ctx_s2;
  reg                                            buf_first_s2;
  reg                                            buf_last_s2;
  reg                                            buf_link_s2;
  reg                                            buf_out_valid;
  wire [                          PGT_PORTS-1:0] buf_out_port;
  reg  [                  PGT_CONTEXT_WIDTH-1:0] buf_out_ctx;
  reg                                            buf_out_first;
  reg                                            buf_out_last;

  genvar c;

  function automatic [PGT_CONTEXT_WIDTH-1:0] lowest;
    input [PGT_CONTEXTS-1:0] value;
    integer k;
    begin
      lowest = {PGT_CONTEXT_WIDTH{1'b0}};
      for (k = PGT_CONTEXTS - 1; k >= 0; k = k - 1) begin
        if (value[k]) begin
          lowest = k[PGT_CONTEXT_WIDTH-1:0];
        end
      end
    end
  endfunction

  function automatic [PGT_CONTEXT_WIDTH-1:0] round_robin;
    input [PGT_CONTEXTS-1:0] value;
    input [PGT_CONTEXT_WIDTH-1:0] start;
    reg [PGT_CONTEXTS-1:0] upper;
    begin
      upper       = value & ({PGT_CONTEXTS{1'b1}} << start);
      round_robin = lowest((|upper) ? upper : value);
    end
  endfunction

  // Start a frame on a free context
  generate
    for (c = 0; c < PGT_PORTS; c = c + 1) begin : g_start
      wire [PGT_CONTEXT_WIDTH-1:0] buf_context_index;
      wire [  PGT_QUEUE_WIDTH-1:0] buf_queue;

      assign buf_context_index = {c[PGT_PORT_WIDTH-1:0], egr_start_path[c]};
      assign buf_queue = {
        c[PGT_PORT_WIDTH-1:0], egr_start_class[c*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]
      };
      assign egr_start_ready[c] = buf_port_enable[c] && !buf_abort[c] &&
          !buf_busy[buf_context_index] &&
          buf_head_valid[buf_queue];
    end
  endgenerate

  assign buf_deq_valid      = egr_start_valid & egr_start_ready;
  assign buf_deq_class      = egr_start_class;

  // Sort the contexts into the four levels
  assign buf_eligible       = buf_base & ~buf_blocked;
  assign buf_level_opening  = buf_eligible & EXPRESS & buf_ctx_opening;
  assign buf_level_starving = buf_eligible & buf_ctx_starving;
  assign buf_level_express  = buf_eligible & EXPRESS;

  always @(*) begin
    if (|buf_level_opening) begin
      buf_chosen = buf_level_opening;
    end else if (|buf_level_starving) begin
      buf_chosen = buf_level_starving;
    end else if (|buf_level_express) begin
      buf_chosen = buf_level_express;
    end else begin
      buf_chosen = buf_eligible;
    end
  end

  assign buf_grant_valid = |buf_eligible;
  assign buf_grant_index = round_robin(buf_chosen, buf_rr_next);
  assign buf_grant_bank   =
      buf_ctx_cell[buf_grant_index*PGT_CELL_WIDTH+PGT_CELL_WIDTH-1-:PGT_BANK_WIDTH];
  assign buf_grant_denied = |(buf_base & buf_blocked);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rr_next <= {PGT_CONTEXT_WIDTH{1'b0}};
    end else if (buf_grant_valid) begin
      buf_rr_next <= buf_grant_index + 1'b1;
    end
  end

  // Per-context state
  generate
    for (c = 0; c < PGT_CONTEXTS; c = c + 1) begin : g_context
      localparam integer PORT = c / PGT_PATHS;
      localparam integer LOW_MARK = (PORT < PGT_XG_PORTS) ? LOW_MARK_XG : LOW_MARK_GE;
      localparam integer CREDITS = (PORT < PGT_XG_PORTS) ? PGT_TXF_CREDITS_XG : PGT_TXF_CREDITS_GE;
      localparam [PGT_TXF_CREDIT_WIDTH-1:0] CREDIT_FULL = CREDITS[PGT_TXF_CREDIT_WIDTH-1:0];
      localparam integer CREDIT_LOW_COUNT = CREDITS - LOW_MARK;
      localparam [PGT_TXF_CREDIT_WIDTH-1:0] CREDIT_LOW = CREDIT_LOW_COUNT[PGT_TXF_CREDIT_WIDTH-1:0];

      reg                               buf_active;
      reg  [       PGT_CLASS_WIDTH-1:0] buf_frame_class;
      reg  [        PGT_CELL_WIDTH-1:0] buf_frame_first;
      reg                               buf_frame_timed;
      reg  [PGT_RELEASE_FULL_WIDTH-1:0] buf_frame_release;
      reg  [  PGT_CELL_COUNT_WIDTH-1:0] buf_frame_cells;
      reg  [        PGT_CELL_WIDTH-1:0] buf_current_cell;
      reg  [   PGT_CELL_WORD_WIDTH-1:0] buf_word;
      reg  [        PGT_CELL_WIDTH-1:0] buf_next_cell;
      reg  [            LEFT_WIDTH-1:0] buf_left;
      reg  [            LEAD_WIDTH-1:0] buf_lead;
      reg  [  PGT_TXF_CREDIT_WIDTH-1:0] buf_credit;
      wire                              buf_granted;
      wire [       PGT_QUEUE_WIDTH-1:0] buf_queue;
      wire [      PGT_LENGTH_WIDTH-1:0] buf_length;
      wire                              buf_round_up;
      wire [            LEFT_WIDTH-1:0] buf_words;

      assign buf_loaded[c] = buf_deq_valid[PORT] && (egr_start_path[PORT] == c[0]);
      assign buf_granted = buf_grant_valid && (buf_grant_index == c);
      assign buf_queue = {
        PORT[PGT_PORT_WIDTH-1:0], egr_start_class[PORT*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]
      };
      assign buf_length = buf_head_length[buf_queue*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH];

      // Header word plus the data words rounded up
      assign buf_round_up = |buf_length[PGT_WORD_BYTE_WIDTH-1:0];
      assign buf_words = buf_length[PGT_LENGTH_WIDTH-1:PGT_WORD_BYTE_WIDTH] +
          {{(LEFT_WIDTH - 1) {1'b0}}, buf_round_up} + {{(LEFT_WIDTH - 1) {1'b0}}, 1'b1};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_active      <= 1'b0;
          buf_left        <= {LEFT_WIDTH{1'b0}};
          buf_lead        <= {LEAD_WIDTH{1'b0}};
          buf_word        <= {PGT_CELL_WORD_WIDTH{1'b0}};
          buf_frame_timed <= 1'b0;
        end else if (buf_loaded[c]) begin
          buf_active      <= 1'b1;
          buf_left        <= buf_words;
          buf_lead        <= 2'd2;
          buf_word        <= {PGT_CELL_WORD_WIDTH{1'b0}};
          buf_frame_timed <= egr_start_timed[PORT];
        end else if (buf_granted) begin
          buf_active <= !buf_ctx_last[c];
          buf_left   <= buf_left - 1'b1;
          buf_lead   <= buf_lead - (buf_lead != {LEAD_WIDTH{1'b0}});
          buf_word   <= buf_word + 1'b1;
        end else if (buf_ended[c]) begin
          buf_active <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (buf_loaded[c]) begin
          buf_frame_class <= egr_start_class[PORT*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH];
          buf_frame_first <= buf_head_first[buf_queue*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
          buf_frame_release <= egr_start_release[PORT*PGT_RELEASE_FULL_WIDTH+:PGT_RELEASE_FULL_WIDTH];
          buf_frame_cells <= buf_head_cells[buf_queue*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH];
          buf_current_cell <= buf_head_first[buf_queue*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
        end else if (buf_granted && (buf_word == {PGT_CELL_WORD_WIDTH{1'b1}})) begin
          buf_current_cell <= buf_next_cell;
        end
        if (buf_valid_s2 && buf_link_s2 && (buf_ctx_s2 == c)) begin
          buf_next_cell <= buf_link_read_data;
        end
      end

      // Credits, refilled while the port is aborted
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_credit <= CREDIT_FULL;
        end else if (buf_abort[PORT]) begin
          buf_credit <= CREDIT_FULL;
        end else begin
          buf_credit <= buf_credit - {{(PGT_TXF_CREDIT_WIDTH - 1) {1'b0}}, buf_granted} +
              {{(PGT_TXF_CREDIT_WIDTH - 1) {1'b0}}, txw_credit[c]};
        end
      end

      assign buf_busy[c] = buf_active;
      assign buf_ctx_last[c] = (buf_left == {{(LEFT_WIDTH - 1) {1'b0}}, 1'b1});
      assign buf_ctx_linked[c] = (buf_word == {PGT_CELL_WORD_WIDTH{1'b0}}) &&
          (buf_left > PGT_CELL_WORDS[LEFT_WIDTH-1:0]);
      assign buf_ctx_opening[c] = (buf_lead != {LEAD_WIDTH{1'b0}});
      assign buf_ctx_leading[c] = (buf_lead == 2'd2);
      assign buf_ctx_starving[c] = (buf_credit > CREDIT_LOW);
      assign buf_blocked[c] = buf_pick_valid && buf_pick_wins &&
          (buf_current_cell[PGT_CELL_WIDTH-1-:PGT_BANK_WIDTH] == buf_pick_bank);
      assign buf_base[c] = buf_active && (buf_credit != {PGT_TXF_CREDIT_WIDTH{1'b0}}) &&
          !buf_abort[PORT] &&
          (!buf_ctx_last[c] || buf_room);
      assign buf_ctx_class[c*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH] = buf_frame_class;
      assign buf_ctx_first[c*PGT_CELL_WIDTH+:PGT_CELL_WIDTH] = buf_frame_first;
      assign buf_ctx_timed[c] = buf_active && buf_frame_timed;
      assign buf_ctx_release[c*PGT_RELEASE_FULL_WIDTH+:PGT_RELEASE_FULL_WIDTH] = buf_frame_release;
      assign buf_ctx_cells[c*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH] = buf_frame_cells;
      assign buf_ctx_cell[c*PGT_CELL_WIDTH+:PGT_CELL_WIDTH] = buf_current_cell;
      assign buf_ctx_word[c*PGT_CELL_WORD_WIDTH+:PGT_CELL_WORD_WIDTH] = buf_word;
    end
  endgenerate

  assign ctx_busy  = buf_busy;
  assign ctx_timed = buf_ctx_timed;

  // Release the frame at its last word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_read_release_valid <= 1'b0;
      buf_read_release_queue <= {PGT_QUEUE_WIDTH{1'b0}};
      buf_read_release_first <= {PGT_CELL_WIDTH{1'b0}};
      buf_read_release_cells <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else begin
      buf_read_release_valid <= buf_grant_valid && buf_ctx_last[buf_grant_index];
      buf_read_release_queue <= {
        buf_grant_index[PGT_CONTEXT_WIDTH-1:1],
        buf_ctx_class[buf_grant_index*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]
      };
      buf_read_release_first <= buf_ctx_first[buf_grant_index*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
      buf_read_release_cells <=
          buf_ctx_cells[buf_grant_index*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH];
    end
  end

  // End the frames of an aborted port one at a time
  assign buf_abort_pick = lowest(ended_request(buf_busy, buf_abort));
  assign buf_abort_take = (|ended_request(
      buf_busy, buf_abort
  )) && (!buf_abort_release_valid || buf_abort_release_ready);
  assign buf_ended = {{(PGT_CONTEXTS - 1) {1'b0}}, buf_abort_take} << buf_abort_pick;

  function automatic [PGT_CONTEXTS-1:0] ended_request;
    input [PGT_CONTEXTS-1:0] active_now;
    input [PGT_PORTS-1:0] aborted;
    integer k;
    begin
      for (k = 0; k < PGT_CONTEXTS; k = k + 1) begin
        ended_request[k] = active_now[k] && aborted[k/PGT_PATHS];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_abort_release_valid <= 1'b0;
      buf_abort_release_queue <= {PGT_QUEUE_WIDTH{1'b0}};
      buf_abort_release_first <= {PGT_CELL_WIDTH{1'b0}};
      buf_abort_release_cells <= {PGT_CELL_COUNT_WIDTH{1'b0}};
    end else if (buf_abort_take) begin
      buf_abort_release_valid <= 1'b1;
      buf_abort_release_queue <= {
        buf_abort_pick[PGT_CONTEXT_WIDTH-1:1],
        buf_ctx_class[buf_abort_pick*PGT_CLASS_WIDTH+:PGT_CLASS_WIDTH]
      };
      buf_abort_release_first <= buf_ctx_first[buf_abort_pick*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
      buf_abort_release_cells <=
          buf_ctx_cells[buf_abort_pick*PGT_CELL_COUNT_WIDTH+:PGT_CELL_COUNT_WIDTH];
    end else if (buf_abort_release_ready) begin
      buf_abort_release_valid <= 1'b0;
    end
  end

  // Issue the bank read and the link fetch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_bank_read_valid <= 1'b0;
      buf_valid_s1        <= 1'b0;
    end else begin
      buf_bank_read_valid <= buf_grant_valid;
      buf_valid_s1        <= buf_grant_valid;
    end
  end

  always @(posedge clk) begin
    if (buf_grant_valid) begin
      buf_bank_read_bank <= buf_grant_bank;
      buf_bank_read_address <= {
        buf_ctx_cell[buf_grant_index*PGT_CELL_WIDTH+:PGT_BANK_CELL_WIDTH],
        buf_ctx_word[buf_grant_index*PGT_CELL_WORD_WIDTH+:PGT_CELL_WORD_WIDTH]
      };
      buf_ctx_s1 <= buf_grant_index;
      buf_first_s1 <= buf_ctx_leading[buf_grant_index];
      buf_last_s1 <= buf_ctx_last[buf_grant_index];
      buf_link_s1 <= buf_ctx_linked[buf_grant_index];
      buf_cell_s1 <= buf_ctx_cell[buf_grant_index*PGT_CELL_WIDTH+:PGT_CELL_WIDTH];
    end
  end

  assign buf_link_read_enable  = buf_valid_s1 && buf_link_s1;
  assign buf_link_read_address = buf_cell_s1;

  // Carry the word to the transmit bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_valid_s2  <= 1'b0;
      buf_ctx_s2    <= {PGT_CONTEXT_WIDTH{1'b0}};
      buf_first_s2  <= 1'b0;
      buf_last_s2   <= 1'b0;
      buf_link_s2   <= 1'b0;
      buf_out_valid <= 1'b0;
      buf_out_ctx   <= {PGT_CONTEXT_WIDTH{1'b0}};
      buf_out_first <= 1'b0;
      buf_out_last  <= 1'b0;
    end else begin
      buf_valid_s2  <= buf_valid_s1;
      buf_ctx_s2    <= buf_ctx_s1;
      buf_first_s2  <= buf_first_s1;
      buf_last_s2   <= buf_last_s1;
      buf_link_s2   <= buf_link_s1;
      buf_out_valid <= buf_valid_s2 && !buf_abort[buf_ctx_s2[PGT_CONTEXT_WIDTH-1:1]];
      buf_out_ctx   <= buf_ctx_s2;
      buf_out_first <= buf_first_s2;
      buf_out_last  <= buf_last_s2;
    end
  end

  always @(posedge clk) begin
    if (buf_valid_s2) begin
      txw_data <= buf_bank_read_data;
    end
  end

  // Send the release time of a timed start with its header word. The context
  // keeps it until its last word is granted, well after the header leaves.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txw_timed   <= 1'b0;
      txw_release <= {PGT_RELEASE_FULL_WIDTH{1'b0}};
    end else if (buf_valid_s2 && buf_first_s2) begin
      txw_timed   <= buf_ctx_timed[buf_ctx_s2];
      txw_release <= buf_ctx_release[buf_ctx_s2*PGT_RELEASE_FULL_WIDTH+:PGT_RELEASE_FULL_WIDTH];
    end
  end

  // Words already in flight when an abort rises are dropped at the output
  assign buf_out_port = {{(PGT_PORTS - 1) {1'b0}}, buf_out_valid} <<
      buf_out_ctx[PGT_CONTEXT_WIDTH-1:1];
  assign txw_valid = buf_out_port & ~txb_abort;
  assign txw_path = buf_out_ctx[0];
  assign txw_first = buf_out_first;
  assign txw_last = buf_out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_tx_frame <= {PGT_CONTEXTS{1'b0}};
    end else begin
      evt_tx_frame <= {{(PGT_CONTEXTS - 1) {1'b0}}, (|txw_valid) && buf_out_last} << buf_out_ctx;
    end
  end

endmodule
