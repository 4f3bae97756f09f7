// Receive bridge frame engine

module pgt_rx_core (
    clk,
    rst_n,
    rx_reset,
    port_reset,
    port_disabled,
    fifo_rd_valid,
    fifo_rd_ready,
    fifo_rd_header,
    fifo_rd_last,
    fifo_rd_error,
    fifo_rd_truncated,
    fifo_rd_count,
    fifo_rd_data,
    cfg_pvid,
    cfg_pcp,
    alc_req,
    alc_first,
    alc_prev,
    alc_ack,
    alc_ok,
    alc_cell,
    bwr_valid,
    bwr_ready,
    bwr_addr,
    bwr_data,
    look_valid,
    look_free,
    look_mac,
    look_vid,
    end_valid,
    end_free,
    end_first_cell,
    end_last_cell,
    end_cells,
    end_length,
    end_status,
    end_ns,
    end_vid,
    end_pcp,
    end_vlan,
    end_rtag,
    end_seq,
    end_source,
    end_has_lookup,
    end_has_write,
    end_spare,
    write_done
);

  // Entries of the input stage and of the write queue. One entry takes a word
  // every other cycle, which is enough at 1G.
  parameter integer QUEUE_ENTRIES = 2;

  `include "pgt_defs.vh"

  localparam QUEUE_TWO = QUEUE_ENTRIES > 1;
  localparam [1:0] QUEUE_FULL = QUEUE_ENTRIES[1:0];

  localparam integer INDEX_WIDTH = 8;
  localparam [INDEX_WIDTH-1:0] INDEX_MAX = {INDEX_WIDTH{1'b1}};
  localparam integer WRITE_WORDS_INT = (PGT_FRAME_MAX + PGT_WORD_BYTES - 1) / PGT_WORD_BYTES;
  localparam [INDEX_WIDTH-1:0] WRITE_WORDS = WRITE_WORDS_INT[INDEX_WIDTH-1:0];
  localparam [PGT_LENGTH_WIDTH-1:0] LENGTH_MIN = PGT_FRAME_MIN[PGT_LENGTH_WIDTH-1:0];
  localparam [PGT_LENGTH_WIDTH-1:0] LENGTH_MAX = PGT_FRAME_MAX[PGT_LENGTH_WIDTH-1:0];
  localparam integer ENTRY_WIDTH = PGT_WORD_WIDTH + PGT_WORD_BYTE_WIDTH + 4;
  localparam integer WRITE_WIDTH = PGT_WORD_WIDTH + PGT_WORD_ADDR_WIDTH + 2;

  input wire clk;
  input wire rst_n;
  input wire rx_reset;
  input wire port_reset;
  input wire port_disabled;
  input wire fifo_rd_valid;
  output wire fifo_rd_ready;
  input wire fifo_rd_header;
  input wire fifo_rd_last;
  input wire fifo_rd_error;
  input wire fifo_rd_truncated;
  input wire [PGT_WORD_BYTE_WIDTH-1:0] fifo_rd_count;
  input wire [PGT_WORD_WIDTH-1:0] fifo_rd_data;
  input wire [PGT_VID_WIDTH-1:0] cfg_pvid;
  input wire [PGT_PCP_WIDTH-1:0] cfg_pcp;
  output wire alc_req;
  output wire alc_first;
  output wire [PGT_CELL_WIDTH-1:0] alc_prev;
  input wire alc_ack;
  input wire alc_ok;
  input wire [PGT_CELL_WIDTH-1:0] alc_cell;
  output wire bwr_valid;
  input wire bwr_ready;
  output wire [PGT_WORD_ADDR_WIDTH-1:0] bwr_addr;
  output wire [PGT_WORD_WIDTH-1:0] bwr_data;
  output wire look_valid;
  input wire look_free;
  output wire [PGT_MAC_WIDTH-1:0] look_mac;
  output wire [PGT_VID_WIDTH-1:0] look_vid;
  output wire end_valid;
  input wire end_free;
  output wire [PGT_CELL_WIDTH-1:0] end_first_cell;
  output wire [PGT_CELL_WIDTH-1:0] end_last_cell;
  output wire [PGT_CELL_COUNT_WIDTH-1:0] end_cells;
  output wire [PGT_LENGTH_WIDTH-1:0] end_length;
  output reg [PGT_STATUS_WIDTH-1:0] end_status;
  output wire [PGT_NS_WIDTH-1:0] end_ns;
  output wire [PGT_VID_WIDTH-1:0] end_vid;
  output wire [PGT_PCP_WIDTH-1:0] end_pcp;
  output wire end_vlan;
  output wire end_rtag;
  output wire [PGT_SEQ_WIDTH-1:0] end_seq;
  output wire [PGT_MAC_WIDTH-1:0] end_source;
  output wire end_has_lookup;
  output wire end_has_write;
  output wire end_spare;
  output wire write_done;

  // Entry stage
  reg  [                                1:0] stage_count;
  reg  [                    ENTRY_WIDTH-1:0] stage_head;
  reg  [                    ENTRY_WIDTH-1:0] stage_tail;
  wire [                    ENTRY_WIDTH-1:0] stage_in;
  wire                                       stage_push;
  wire                                       stage_pop;
  wire [                                1:0] stage_left;
  wire                                       entry_valid;
  wire                                       entry_header;
  wire                                       entry_last;
  wire                                       entry_error;
  wire                                       entry_truncated;
  wire [            PGT_WORD_BYTE_WIDTH-1:0] entry_count;
  wire [                 PGT_WORD_WIDTH-1:0] entry_data;

  // Frame context
  reg                                        frame_active;
  reg  [                   PGT_NS_WIDTH-1:0] frame_ns;
  reg  [                    INDEX_WIDTH-1:0] word_index;
  reg  [           PGT_CELL_COUNT_WIDTH-1:0] frame_cells;
  reg  [                 PGT_CELL_WIDTH-1:0] first_cell;
  reg  [                 PGT_CELL_WIDTH-1:0] current_cell;
  reg                                        frame_no_cell;
  reg                                        frame_wrote;
  reg                                        frame_tail_sent;
  reg                                        frame_has_lookup;
  reg  [                  PGT_VID_WIDTH-1:0] frame_vid;
  reg  [                  PGT_PCP_WIDTH-1:0] frame_pcp;
  reg                                        frame_vlan;
  reg                                        frame_rtag;
  reg  [                  PGT_SEQ_WIDTH-1:0] frame_seq;
  reg  [                  PGT_MAC_WIDTH-1:0] frame_source;

  // Spare cell
  reg                                        alc_req_q;
  reg                                        alc_first_q;
  reg  [                 PGT_CELL_WIDTH-1:0] alc_prev_q;
  reg                                        spare_valid;
  reg  [                 PGT_CELL_WIDTH-1:0] spare_cell;
  reg                                        alc_failed;
  wire                                       link_ok;

  // Write queue
  reg  [                                1:0] wb_count;
  reg  [                    WRITE_WIDTH-1:0] wb_head;
  reg  [                    WRITE_WIDTH-1:0] wb_tail;
  wire [                    WRITE_WIDTH-1:0] wb_in;
  wire                                       wb_free;
  wire                                       wb_push;
  wire                                       wb_retire;
  wire [                                1:0] wb_left;
  wire                                       wb_head_null;
  wire                                       wb_head_tail;

  // Word 0 and word 1 fields
  wire [                  PGT_MAC_WIDTH-1:0] parse_dest;
  wire [                  PGT_MAC_WIDTH-1:0] parse_source;
  wire [                               15:0] parse_type;
  wire [                  PGT_PCP_WIDTH-1:0] parse_tci_pcp;
  wire [                  PGT_VID_WIDTH-1:0] parse_tci_vid;
  wire                                       parse_vlan;
  wire                                       parse_rtag_plain;
  wire [                  PGT_VID_WIDTH-1:0] parse_vid;
  wire [                  PGT_PCP_WIDTH-1:0] parse_pcp;
  wire [                               15:0] parse_inner_type;
  wire [                  PGT_SEQ_WIDTH-1:0] parse_seq;
  wire                                       parse_rtag_tagged;

  // Entry decisions
  wire                                       frame_cut;
  wire                                       frame_start;
  wire                                       entry_discard;
  wire                                       entry_lost;
  wire                                       data_word;
  wire                                       first_word;
  wire                                       second_word;
  wire                                       marker_word;
  wire                                       write_wanted;
  wire                                       cell_boundary;
  wire                                       need_cell;
  wire                                       cell_wait;
  wire                                       cell_none;
  wire                                       do_write;
  wire                                       tail_word;
  wire                                       need_lookup;
  wire                                       word_end;
  wire                                       null_on_end;
  wire                                       null_on_cut;
  wire                                       data_go;
  wire                                       cut_go;
  wire                                       start_go;
  wire                                       lost_go;
  wire                                       empty_end;
  wire                                       spare_return;
  wire                                       take_cell;
  wire                                       parse_first;
  wire                                       parse_second;
  wire [                 PGT_CELL_WIDTH-1:0] write_cell;
  wire [            PGT_CELL_WORD_WIDTH-1:0] write_offset;

  // Frame end
  wire                                       end_truncated;
  wire                                       end_no_cell;
  wire                                       end_error;
  wire                                       end_oversize;
  wire                                       end_runt;
  wire                                       end_counted;
  wire [INDEX_WIDTH+PGT_WORD_BYTE_WIDTH-1:0] length_base;
  wire [INDEX_WIDTH+PGT_WORD_BYTE_WIDTH-1:0] length_full;
  wire                                       length_over;
  wire                                       frame_rtag_now;
  wire                                       frame_vlan_now;

  // Hold FIFO entries in a register stage
  //
  // The stage is flushed while the port is disabled, which drops entries of a
  // frame that is being cut. During a port reset it keeps draining instead, so
  // that frames still in the FIFO are counted.
  assign stage_in = {
    fifo_rd_header, fifo_rd_last, fifo_rd_error, fifo_rd_truncated, fifo_rd_count, fifo_rd_data
  };
  assign fifo_rd_ready = (stage_count != QUEUE_FULL);
  assign stage_push = fifo_rd_valid & fifo_rd_ready;
  assign stage_left = stage_count - {1'b0, stage_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count <= 2'd0;
      stage_head  <= {ENTRY_WIDTH{1'b0}};
      stage_tail  <= {ENTRY_WIDTH{1'b0}};
    end else if (rx_reset && !port_reset) begin
      stage_count <= 2'd0;
    end else begin
      stage_count <= stage_left + {1'b0, stage_push};
      case (stage_left)
        2'd0: begin
          stage_head <= stage_in;
        end
        2'd1: begin
          if (QUEUE_TWO) begin
            if (stage_pop) begin
              stage_head <= stage_tail;
            end
            stage_tail <= stage_in;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign entry_valid = (stage_count != 2'd0);
  assign {entry_header, entry_last, entry_error, entry_truncated, entry_count, entry_data} =
      stage_head;

  // Parse the first two words
  assign parse_dest = {
    entry_data[7:0],
    entry_data[15:8],
    entry_data[23:16],
    entry_data[31:24],
    entry_data[39:32],
    entry_data[47:40]
  };
  assign parse_source = {
    entry_data[55:48],
    entry_data[63:56],
    entry_data[71:64],
    entry_data[79:72],
    entry_data[87:80],
    entry_data[95:88]
  };
  assign parse_type = {entry_data[103:96], entry_data[111:104]};
  assign parse_tci_pcp = entry_data[119:117];
  assign parse_tci_vid = {entry_data[115:112], entry_data[127:120]};
  assign parse_vlan = (parse_type == PGT_ETYPE_VLAN);
  assign parse_rtag_plain = (parse_type == PGT_ETYPE_RTAG);
  // Take the port VID for untagged and priority-tagged frames
  assign parse_vid = (parse_vlan && (parse_tci_vid != {PGT_VID_WIDTH{1'b0}})) ? parse_tci_vid : cfg_pvid;
  assign parse_pcp = parse_vlan ? parse_tci_pcp : cfg_pcp;
  assign parse_inner_type = {entry_data[7:0], entry_data[15:8]};
  assign parse_rtag_tagged = (parse_inner_type == PGT_ETYPE_RTAG);
  assign parse_seq = frame_vlan ? {entry_data[39:32], entry_data[47:40]} :
      {entry_data[7:0], entry_data[15:8]};

  // Classify the head entry
  //
  // A header that arrives inside a frame means the rest of that frame was lost
  // to a port reset, so the frame is cut first and the header is kept.
  assign frame_cut = frame_active & (rx_reset | (entry_valid & entry_header));
  assign frame_start = ~frame_active & ~rx_reset & entry_valid & entry_header;
  assign entry_lost = ~frame_active & port_reset & entry_valid & entry_header;
  assign entry_discard = ~frame_active & entry_valid & ~entry_lost & (rx_reset | ~entry_header);
  assign data_word = frame_active & ~rx_reset & entry_valid & ~entry_header;

  // Decide the data word
  assign first_word = (word_index == {INDEX_WIDTH{1'b0}});
  assign second_word = (word_index == {{(INDEX_WIDTH - 1) {1'b0}}, 1'b1});
  assign marker_word = entry_truncated;
  assign write_wanted = data_word & ~marker_word & ~frame_no_cell & (word_index < WRITE_WORDS);
  assign cell_boundary = first_word | (word_index[PGT_CELL_WORD_WIDTH-1:0] == {PGT_CELL_WORD_WIDTH{1'b1}});
  assign need_cell = write_wanted & cell_boundary;
  assign cell_wait = need_cell & ~spare_valid & ~alc_failed;
  assign cell_none = need_cell & ~spare_valid & alc_failed;
  assign do_write = write_wanted & (~cell_boundary | spare_valid);
  assign tail_word = do_write & entry_last;
  assign need_lookup = data_word & ~marker_word & first_word;
  assign word_end = data_word & entry_last;
  assign null_on_end = word_end & ~do_write & frame_wrote & ~frame_tail_sent;
  assign null_on_cut = frame_wrote & ~frame_tail_sent;

  assign data_go = data_word & ~cell_wait & (~need_lookup | look_free) &
      (~(do_write | null_on_end) | wb_free) & (~word_end | end_free);
  assign cut_go = frame_cut & end_free & (~null_on_cut | wb_free);
  assign start_go = frame_start & (~entry_last | end_free);
  assign stage_pop = data_go | start_go | entry_discard | lost_go;

  // Close a frame whose header drains during a port reset as truncated
  assign lost_go = entry_lost & end_free;
  assign empty_end = start_go | lost_go | spare_return;

  // Return the spare cell of a disabled port, as a closed frame of that one
  // cell that is not counted
  assign spare_return = port_disabled & spare_valid & ~frame_active & ~entry_lost & end_free;

  assign take_cell = data_go & need_cell & spare_valid;
  assign parse_first = data_go & need_lookup;
  assign parse_second = data_go & ~marker_word & second_word;

  // Keep the frame context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active     <= 1'b0;
      frame_ns         <= {PGT_NS_WIDTH{1'b0}};
      word_index       <= {INDEX_WIDTH{1'b0}};
      frame_cells      <= {PGT_CELL_COUNT_WIDTH{1'b0}};
      first_cell       <= {PGT_CELL_WIDTH{1'b0}};
      current_cell     <= {PGT_CELL_WIDTH{1'b0}};
      frame_no_cell    <= 1'b0;
      frame_wrote      <= 1'b0;
      frame_tail_sent  <= 1'b0;
      frame_has_lookup <= 1'b0;
      frame_vid        <= {PGT_VID_WIDTH{1'b0}};
      frame_pcp        <= {PGT_PCP_WIDTH{1'b0}};
      frame_vlan       <= 1'b0;
      frame_rtag       <= 1'b0;
      frame_seq        <= {PGT_SEQ_WIDTH{1'b0}};
      frame_source     <= {PGT_MAC_WIDTH{1'b0}};
    end else begin
      if (start_go) begin
        frame_active     <= ~entry_last;
        frame_ns         <= entry_data[PGT_NS_WIDTH-1:0];
        word_index       <= {INDEX_WIDTH{1'b0}};
        frame_cells      <= {PGT_CELL_COUNT_WIDTH{1'b0}};
        frame_no_cell    <= 1'b0;
        frame_wrote      <= 1'b0;
        frame_tail_sent  <= 1'b0;
        frame_has_lookup <= 1'b0;
        frame_vid        <= cfg_pvid;
        frame_pcp        <= cfg_pcp;
        frame_vlan       <= 1'b0;
        frame_rtag       <= 1'b0;
        frame_seq        <= {PGT_SEQ_WIDTH{1'b0}};
      end else if (cut_go) begin
        frame_active <= 1'b0;
      end else if (data_go) begin
        if (entry_last) begin
          frame_active <= 1'b0;
        end
        if (!marker_word && word_index != INDEX_MAX) begin
          word_index <= word_index + 1'b1;
        end
        if (take_cell) begin
          current_cell <= spare_cell;
          frame_cells  <= frame_cells + 1'b1;
          if (first_word) begin
            first_cell <= spare_cell;
          end
        end
        if (cell_none) begin
          frame_no_cell <= 1'b1;
        end
        if (do_write) begin
          frame_wrote <= 1'b1;
        end
        if (tail_word) begin
          frame_tail_sent <= 1'b1;
        end
        if (parse_first) begin
          frame_has_lookup <= 1'b1;
          frame_vid        <= parse_vid;
          frame_pcp        <= parse_pcp;
          frame_vlan       <= parse_vlan;
          frame_rtag       <= parse_rtag_plain;
          frame_source     <= parse_source;
        end
        if (parse_second) begin
          frame_seq <= parse_seq;
          if (frame_vlan) begin
            frame_rtag <= parse_rtag_tagged;
          end
        end
      end
    end
  end

  // Request the next cell ahead of need
  //
  // A request made while a frame is writing names the frame's latest cell as
  // its predecessor. The spare is taken only after its grant and the next
  // request follows at once, so a spare that continues a frame is always linked
  // to the frame's latest cell. A spare granted between frames links nothing
  // and can only start a frame.
  assign link_ok = frame_active & ~frame_no_cell & (frame_cells != {PGT_CELL_COUNT_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_req_q   <= 1'b0;
      alc_first_q <= 1'b1;
      alc_prev_q  <= {PGT_CELL_WIDTH{1'b0}};
      spare_valid <= 1'b0;
      spare_cell  <= {PGT_CELL_WIDTH{1'b0}};
      alc_failed  <= 1'b0;
    end else begin
      if (alc_req_q && alc_ack) begin
        alc_req_q  <= 1'b0;
        alc_failed <= ~alc_ok;
        if (alc_ok) begin
          spare_valid <= 1'b1;
          spare_cell  <= alc_cell;
        end
      end else if (!alc_req_q && !spare_valid && !port_disabled) begin
        alc_req_q   <= 1'b1;
        alc_first_q <= ~link_ok;
        alc_prev_q  <= current_cell;
      end

      if (take_cell || spare_return) begin
        spare_valid <= 1'b0;
      end
    end
  end

  assign alc_req = alc_req_q;
  assign alc_first = alc_first_q;
  assign alc_prev = alc_prev_q;

  // Queue words for the write port
  //
  // A frame that stops writing before its last entry queues a null tail, so
  // the count of finished frames moves only after all its words are accepted.
  assign write_cell = take_cell ? spare_cell : current_cell;
  assign write_offset = word_index[PGT_CELL_WORD_WIDTH-1:0] + 1'b1;
  assign wb_push = (data_go & (do_write | null_on_end)) | (cut_go & null_on_cut);
  assign wb_in = {
    ~(data_go & do_write), tail_word | ~(data_go & do_write), write_cell, write_offset, entry_data
  };
  assign wb_free = (wb_count != QUEUE_FULL);
  assign wb_head_null = wb_head[WRITE_WIDTH-1];
  assign wb_head_tail = wb_head[WRITE_WIDTH-2];
  assign wb_retire = (wb_count != 2'd0) & (wb_head_null | bwr_ready);
  assign wb_left = wb_count - {1'b0, wb_retire};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_count <= 2'd0;
      wb_head  <= {WRITE_WIDTH{1'b0}};
      wb_tail  <= {WRITE_WIDTH{1'b0}};
    end else begin
      wb_count <= wb_left + {1'b0, wb_push};
      case (wb_left)
        2'd0: begin
          wb_head <= wb_in;
        end
        2'd1: begin
          if (QUEUE_TWO) begin
            if (wb_retire) begin
              wb_head <= wb_tail;
            end
            wb_tail <= wb_in;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign bwr_valid = (wb_count != 2'd0) & ~wb_head_null;
  assign bwr_addr = wb_head[PGT_WORD_WIDTH+:PGT_WORD_ADDR_WIDTH];
  assign bwr_data = wb_head[PGT_WORD_WIDTH-1:0];
  assign write_done = wb_retire & wb_head_tail;

  // Issue the destination lookup from word 0
  assign look_valid = parse_first;
  assign look_mac = parse_dest;
  assign look_vid = parse_vid;

  // Close the frame
  assign end_valid = (data_go & word_end) | cut_go | (start_go & entry_last) | lost_go | spare_return;
  assign end_truncated = ~data_go | marker_word;
  assign end_no_cell = frame_no_cell | (data_go & cell_none);
  assign end_counted = data_go & ~marker_word;
  assign end_error = end_counted & entry_error;

  // Count the bytes, saturating at the field width
  assign length_base = {word_index, {PGT_WORD_BYTE_WIDTH{1'b0}}};
  assign length_full = length_base + (end_counted ?
      {{INDEX_WIDTH{1'b0}}, entry_count} + 1'b1 : {(INDEX_WIDTH + PGT_WORD_BYTE_WIDTH) {1'b0}});
  assign length_over = (word_index == INDEX_MAX) |
      (|length_full[INDEX_WIDTH+PGT_WORD_BYTE_WIDTH-1:PGT_LENGTH_WIDTH]);
  assign end_length = empty_end ? {PGT_LENGTH_WIDTH{1'b0}} :
      (length_over ? {PGT_LENGTH_WIDTH{1'b1}} : length_full[PGT_LENGTH_WIDTH-1:0]);
  assign end_oversize = (end_length > LENGTH_MAX);
  assign end_runt = (end_length < LENGTH_MIN);

  always @(*) begin
    if (end_truncated) begin
      end_status = PGT_STATUS_TRUNCATED;
    end else if (end_no_cell) begin
      end_status = PGT_STATUS_NO_CELL;
    end else if (end_error) begin
      end_status = PGT_STATUS_RX_ERROR;
    end else if (end_oversize) begin
      end_status = PGT_STATUS_OVERSIZE;
    end else if (end_runt) begin
      end_status = PGT_STATUS_RUNT;
    end else begin
      end_status = PGT_STATUS_OK;
    end
  end

  assign frame_vlan_now = parse_first ? parse_vlan : frame_vlan;
  assign frame_rtag_now = parse_first ? parse_rtag_plain :
      ((parse_second && frame_vlan) ? parse_rtag_tagged : frame_rtag);

  assign end_first_cell = ((take_cell && first_word) || spare_return) ? spare_cell :
      ((end_cells == {PGT_CELL_COUNT_WIDTH{1'b0}}) ? {PGT_CELL_WIDTH{1'b0}} : first_cell);
  assign end_last_cell = spare_return ? spare_cell : write_cell;
  assign end_cells = (empty_end ? {PGT_CELL_COUNT_WIDTH{1'b0}} : frame_cells) +
      {{(PGT_CELL_COUNT_WIDTH - 1) {1'b0}}, take_cell | spare_return};
  assign end_spare = spare_return;
  assign end_ns = empty_end ? entry_data[PGT_NS_WIDTH-1:0] : frame_ns;
  assign end_vid = empty_end ? cfg_pvid : (parse_first ? parse_vid : frame_vid);
  assign end_pcp = empty_end ? cfg_pcp : (parse_first ? parse_pcp : frame_pcp);
  assign end_vlan = frame_vlan_now & ~empty_end;
  assign end_rtag = frame_rtag_now & ~empty_end;
  assign end_seq = (empty_end || !frame_rtag_now) ? {PGT_SEQ_WIDTH{1'b0}} :
      (parse_second ? parse_seq : frame_seq);
  assign end_source = parse_first ? parse_source : frame_source;
  assign end_has_lookup = ~empty_end & (frame_has_lookup | parse_first);
  assign end_has_write = ~empty_end & (frame_wrote | (data_go & do_write));

endmodule
