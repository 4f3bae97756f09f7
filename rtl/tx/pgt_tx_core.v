// Transmit header and R-tag edit

module pgt_tx_core (
    clk,
    rst_n,
    word_valid,
    word_first,
    word_last,
    word_data,
    word_timed,
    word_release,
    cfg_backbone,
    fifo_wr_valid,
    fifo_wr_data,
    desc_wr_valid,
    desc_wr_data,
    read_count_gray,
    credit
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire word_valid;
  input wire word_first;
  input wire word_last;
  input wire [PGT_WORD_WIDTH-1:0] word_data;
  input wire word_timed;
  input wire [PGT_RELEASE_FULL_WIDTH-1:0] word_release;
  input wire cfg_backbone;
  output wire fifo_wr_valid;
  output wire [PGT_TXF_WIDTH-1:0] fifo_wr_data;
  output wire desc_wr_valid;
  output wire [PGT_TXD_WIDTH-1:0] desc_wr_data;
  input wire [PGT_TXF_CREDIT_WIDTH-1:0] read_count_gray;
  output wire credit;

  // Credit count
  localparam integer COUNT_WIDTH = PGT_TXF_CREDIT_WIDTH;

  // Edit modes
  localparam [1:0] MODE_NONE = 2'd0;
  localparam [1:0] MODE_INSERT = 2'd1;
  localparam [1:0] MODE_STRIP = 2'd2;

  // Position of a data word in the frame
  localparam [1:0] WORD_FIRST = 2'd0;
  localparam [1:0] WORD_SECOND = 2'd1;
  localparam [1:0] WORD_LATER = 2'd2;

  localparam [15:0] RTAG_ETYPE = PGT_ETYPE_RTAG;

  // Header fields
  wire [PGT_LENGTH_WIDTH-1:0] hdr_length = word_data[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH];
  wire [PGT_SEQ_WIDTH-1:0] hdr_seq = word_data[PGT_HDR_SEQ_LSB+:PGT_SEQ_WIDTH];
  wire [PGT_CLASS_WIDTH-1:0] hdr_class = word_data[PGT_HDR_CLASS_LSB+:PGT_CLASS_WIDTH];
  wire [PGT_NS_WIDTH-1:0] hdr_ns = word_data[PGT_HDR_TS_LSB+:PGT_NS_WIDTH];
  wire hdr_insert = cfg_backbone & word_data[PGT_HDR_SEQ_VALID] & ~word_data[PGT_HDR_RTAG];
  wire hdr_strip = ~cfg_backbone & word_data[PGT_HDR_RTAG];

  wire [3:0] hdr_tail_m1;
  wire hdr_insert_spill;
  wire hdr_strip_spill;
  wire [PGT_TXD_WORDS_WIDTH-1:0] hdr_in_words;
  reg [PGT_TXD_WORDS_WIDTH-1:0] hdr_out_words;
  reg hdr_credit;

  // Frame state
  reg txc_in_frame;
  reg [1:0] txc_mode;
  reg txc_after_vlan;
  reg [1:0] txc_position;
  reg [47:0] txc_rtag;
  reg [3:0] txc_last_m1;
  reg txc_spill;
  reg [3:0] txc_spill_m1;
  reg txc_flush;
  reg txc_flush_strip;
  reg [3:0] txc_flush_m1;
  reg [127:0] txc_held;

  // FIFO writes
  reg txc_fifo_valid;
  reg [PGT_TXF_WIDTH-1:0] txc_fifo_data;
  reg [PGT_TXD_WIDTH-1:0] txc_desc_data;

  // Credit return
  wire [COUNT_WIDTH-1:0] txc_read_gray_sync;
  reg [COUNT_WIDTH-1:0] txc_read_count_sync;
  reg [COUNT_WIDTH-1:0] txc_freed_count;
  wire txc_freed;
  wire txc_unwritten;
  reg [COUNT_WIDTH-1:0] txc_credit_pending;
  wire [COUNT_WIDTH-1:0] txc_credit_total;
  reg txc_credit;
  integer bit_index;

  wire header_seen = word_valid & word_first;
  wire data_seen = word_valid & ~word_first & txc_in_frame;

  // Output word for a data word of the frame
  reg edit_write;
  reg [127:0] edit_data;
  reg [3:0] edit_count_m1;
  reg edit_last;

  // Decide the edit from the header. The last input word ends the frame
  // unless its tail spills into one more output word.
  assign hdr_tail_m1      = hdr_length[3:0] - 4'd1;
  assign hdr_insert_spill = (hdr_tail_m1 >= 4'd10);
  assign hdr_strip_spill  = (hdr_tail_m1 >= 4'd6);
  assign hdr_in_words     = hdr_length[PGT_LENGTH_WIDTH-1:4] + {6'd0, |hdr_length[3:0]};

  always @(*) begin
    if (hdr_insert) begin
      hdr_out_words = hdr_in_words + {6'd0, hdr_insert_spill};
      hdr_credit    = ~hdr_insert_spill;
    end else if (hdr_strip) begin
      hdr_out_words = hdr_in_words - {6'd0, ~hdr_strip_spill};
      hdr_credit    = 1'b1;
    end else begin
      hdr_out_words = hdr_in_words;
      hdr_credit    = 1'b1;
    end
  end

  // Keep the frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txc_in_frame   <= 1'b0;
      txc_mode       <= MODE_NONE;
      txc_after_vlan <= 1'b0;
      txc_position   <= WORD_FIRST;
      txc_rtag       <= 48'd0;
      txc_last_m1    <= 4'd0;
      txc_spill      <= 1'b0;
      txc_spill_m1   <= 4'd0;
    end else if (header_seen) begin
      txc_in_frame   <= 1'b1;
      txc_after_vlan <= word_data[PGT_HDR_VLAN];
      txc_position   <= WORD_FIRST;
      txc_rtag       <= {hdr_seq[7:0], hdr_seq[15:8], 16'd0, RTAG_ETYPE[7:0], RTAG_ETYPE[15:8]};
      if (hdr_insert) begin
        txc_mode     <= MODE_INSERT;
        txc_spill    <= hdr_insert_spill;
        txc_last_m1  <= hdr_insert_spill ? 4'd15 : hdr_tail_m1 + 4'd6;
        txc_spill_m1 <= hdr_tail_m1 - 4'd10;
      end else if (hdr_strip) begin
        txc_mode     <= MODE_STRIP;
        txc_spill    <= hdr_strip_spill;
        txc_last_m1  <= hdr_strip_spill ? 4'd15 : hdr_tail_m1 + 4'd10;
        txc_spill_m1 <= hdr_tail_m1 - 4'd6;
      end else begin
        txc_mode     <= MODE_NONE;
        txc_spill    <= 1'b0;
        txc_last_m1  <= hdr_tail_m1;
        txc_spill_m1 <= 4'd0;
      end
    end else if (data_seen) begin
      if (txc_position != WORD_LATER) begin
        txc_position <= txc_position + 2'd1;
      end
      if (word_last) begin
        txc_in_frame <= 1'b0;
      end
    end
  end

  // Shift the data around the R-tag. Bytes 10 to 15 of the held word carry
  // into an insert, bytes 6 to 15 into a strip.
  always @(*) begin
    edit_write    = 1'b0;
    edit_data     = word_data;
    edit_count_m1 = 4'd15;
    edit_last     = 1'b0;
    case (txc_mode)
      MODE_INSERT: begin
        edit_write = 1'b1;
        if (txc_position == WORD_FIRST && !txc_after_vlan) begin
          edit_data = {txc_rtag[31:0], word_data[95:0]};
        end else if (txc_position != WORD_FIRST) begin
          edit_data = {word_data[79:0], txc_held[127:80]};
        end
      end
      MODE_STRIP: begin
        if (txc_position == WORD_FIRST) begin
          edit_write = txc_after_vlan;
        end else if (txc_position == WORD_SECOND && !txc_after_vlan) begin
          edit_write = 1'b1;
          edit_data  = {word_data[47:16], txc_held[95:0]};
        end else if (txc_position == WORD_LATER) begin
          edit_write = 1'b1;
          edit_data  = {word_data[47:0], txc_held[127:48]};
        end
      end
      default: begin
        edit_write = 1'b1;
      end
    endcase
    if (word_last) begin
      edit_count_m1 = txc_last_m1;
      edit_last     = ~txc_spill;
    end
  end

  // Hold the previous word, or the R-tag bytes that follow the first word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txc_held <= 128'd0;
    end else if (data_seen) begin
      if (txc_mode == MODE_INSERT && txc_position == WORD_FIRST) begin
        if (txc_after_vlan) begin
          txc_held[127:80] <= txc_rtag;
        end else begin
          txc_held[127:80] <= {word_data[127:96], txc_rtag[47:32]};
        end
      end else begin
        txc_held <= word_data;
      end
    end
  end

  // Schedule the spill word for the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txc_flush       <= 1'b0;
      txc_flush_strip <= 1'b0;
      txc_flush_m1    <= 4'd0;
    end else begin
      txc_flush       <= data_seen & word_last & txc_spill;
      txc_flush_strip <= (txc_mode == MODE_STRIP);
      txc_flush_m1    <= txc_spill_m1;
    end
  end

  // Write the FIFO and the descriptor straight from this stage. The FIFO
  // entries are the only register, so an extra stage here would only add a
  // word of flops and a cycle.
  always @(*) begin
    txc_fifo_valid = 1'b0;
    txc_fifo_data  = {PGT_TXF_WIDTH{1'b0}};
    if (txc_flush) begin
      txc_fifo_valid = 1'b1;
      txc_fifo_data[PGT_TXF_LAST] = 1'b1;
      txc_fifo_data[PGT_TXF_COUNT_LSB+:4] = txc_flush_m1;
      if (txc_flush_strip) begin
        txc_fifo_data[PGT_TXF_DATA_LSB+:128] = {48'd0, txc_held[127:48]};
      end else begin
        txc_fifo_data[PGT_TXF_DATA_LSB+:128] = {80'd0, txc_held[127:80]};
      end
    end else if (data_seen && edit_write) begin
      txc_fifo_valid = 1'b1;
      txc_fifo_data[PGT_TXF_LAST] = edit_last;
      txc_fifo_data[PGT_TXF_COUNT_LSB+:4] = edit_count_m1;
      txc_fifo_data[PGT_TXF_DATA_LSB+:128] = edit_data;
    end
  end

  always @(*) begin
    txc_desc_data = {PGT_TXD_WIDTH{1'b0}};
    txc_desc_data[PGT_TXD_WORDS_LSB+:PGT_TXD_WORDS_WIDTH] = hdr_out_words;
    txc_desc_data[PGT_TXD_NS_LSB+:PGT_NS_WIDTH] = hdr_ns;
    txc_desc_data[PGT_TXD_CLASS_LSB+:PGT_CLASS_WIDTH] = hdr_class;
    txc_desc_data[PGT_TXD_TIMED] = word_timed;
    txc_desc_data[PGT_TXD_RELEASE_LSB+:PGT_RELEASE_FULL_WIDTH] = word_release;
  end

  assign fifo_wr_valid = txc_fifo_valid;
  assign fifo_wr_data  = txc_fifo_data;
  assign desc_wr_valid = header_seen;
  assign desc_wr_data  = txc_desc_data;

  // Count the words the port side has read
  pgt_sync_bit #(
      .WIDTH(COUNT_WIDTH)
  ) u_read_count_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (read_count_gray),
      .q    (txc_read_gray_sync)
  );

  always @(*) begin
    for (bit_index = 0; bit_index < COUNT_WIDTH; bit_index = bit_index + 1) begin
      txc_read_count_sync[bit_index] = ^(txc_read_gray_sync >> bit_index);
    end
  end

  assign txc_freed = (txc_read_count_sync != txc_freed_count);

  // Return a credit for every slot freed and for every input word that is not
  // written. A spill word reuses the slot of the header (insert) or of the
  // word held back (strip), so that credit stays with the frame.
  assign txc_unwritten = (header_seen & hdr_credit) | (data_seen & ~edit_write & ~txc_spill);
  assign txc_credit_total = txc_credit_pending + {{(COUNT_WIDTH - 1) {1'b0}}, txc_freed} +
      {{(COUNT_WIDTH - 1) {1'b0}}, txc_unwritten};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txc_freed_count    <= {COUNT_WIDTH{1'b0}};
      txc_credit_pending <= {COUNT_WIDTH{1'b0}};
      txc_credit         <= 1'b0;
    end else begin
      if (txc_freed) begin
        txc_freed_count <= txc_freed_count + 1'b1;
      end
      if (txc_credit_total != 0) begin
        txc_credit_pending <= txc_credit_total - 1'b1;
        txc_credit         <= 1'b1;
      end else begin
        txc_credit_pending <= {COUNT_WIDTH{1'b0}};
        txc_credit         <= 1'b0;
      end
    end
  end

  assign credit = txc_credit;

endmodule
