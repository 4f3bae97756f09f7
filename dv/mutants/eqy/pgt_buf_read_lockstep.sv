// Buffer read engine lockstep miter

module pgt_buf_read_lockstep (
    clk,
    rst_n,
    buf_port_enable,
    buf_abort,
    txb_abort,
    buf_room,
    egr_start_valid,
    egr_start_class,
    egr_start_path,
    egr_start_timed,
    egr_start_release,
    buf_head_valid,
    buf_head_first,
    buf_head_length,
    buf_head_cells,
    buf_pick_valid,
    buf_pick_bank,
    buf_pick_wins,
    buf_bank_read_data,
    buf_link_read_data,
    buf_abort_release_ready,
    txw_credit
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PGT_PORTS-1:0] buf_port_enable;
  input wire [PGT_PORTS-1:0] buf_abort;
  input wire [PGT_PORTS-1:0] txb_abort;
  input wire buf_room;
  input wire [PGT_PORTS-1:0] egr_start_valid;
  input wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] egr_start_class;
  input wire [PGT_PORTS-1:0] egr_start_path;
  input wire [PGT_PORTS-1:0] egr_start_timed;
  input wire [PGT_PORTS*PGT_RELEASE_FULL_WIDTH-1:0] egr_start_release;
  input wire [PGT_QUEUES-1:0] buf_head_valid;
  input wire [PGT_QUEUES*PGT_CELL_WIDTH-1:0] buf_head_first;
  input wire [PGT_QUEUES*PGT_LENGTH_WIDTH-1:0] buf_head_length;
  input wire [PGT_QUEUES*PGT_CELL_COUNT_WIDTH-1:0] buf_head_cells;
  input wire buf_pick_valid;
  input wire [PGT_BANK_WIDTH-1:0] buf_pick_bank;
  input wire buf_pick_wins;
  input wire [PGT_WORD_WIDTH-1:0] buf_bank_read_data;
  input wire [PGT_CELL_WIDTH-1:0] buf_link_read_data;
  input wire buf_abort_release_ready;
  input wire [PGT_PORTS*PGT_PATHS-1:0] txw_credit;

  wire [PGT_PORTS-1:0] gold_start_ready;
  wire [PGT_PORTS-1:0] gate_start_ready;
  wire [PGT_CONTEXTS-1:0] gold_ctx_busy;
  wire [PGT_CONTEXTS-1:0] gate_ctx_busy;
  wire [PGT_CONTEXTS-1:0] gold_ctx_timed;
  wire [PGT_CONTEXTS-1:0] gate_ctx_timed;
  wire [PGT_PORTS-1:0] gold_deq_valid;
  wire [PGT_PORTS-1:0] gate_deq_valid;
  wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] gold_deq_class;
  wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] gate_deq_class;
  wire gold_grant_valid;
  wire gate_grant_valid;
  wire [PGT_BANK_WIDTH-1:0] gold_grant_bank;
  wire [PGT_BANK_WIDTH-1:0] gate_grant_bank;
  wire gold_grant_denied;
  wire gate_grant_denied;
  wire gold_bank_read_valid;
  wire gate_bank_read_valid;
  wire [PGT_BANK_WIDTH-1:0] gold_bank_read_bank;
  wire [PGT_BANK_WIDTH-1:0] gate_bank_read_bank;
  wire [PGT_BANK_ADDR_WIDTH-1:0] gold_bank_read_address;
  wire [PGT_BANK_ADDR_WIDTH-1:0] gate_bank_read_address;
  wire gold_link_read_enable;
  wire gate_link_read_enable;
  wire [PGT_CELL_WIDTH-1:0] gold_link_read_address;
  wire [PGT_CELL_WIDTH-1:0] gate_link_read_address;
  wire gold_read_release_valid;
  wire gate_read_release_valid;
  wire [PGT_QUEUE_WIDTH-1:0] gold_read_release_queue;
  wire [PGT_QUEUE_WIDTH-1:0] gate_read_release_queue;
  wire [PGT_CELL_WIDTH-1:0] gold_read_release_first;
  wire [PGT_CELL_WIDTH-1:0] gate_read_release_first;
  wire [PGT_CELL_COUNT_WIDTH-1:0] gold_read_release_cells;
  wire [PGT_CELL_COUNT_WIDTH-1:0] gate_read_release_cells;
  wire gold_abort_release_valid;
  wire gate_abort_release_valid;
  wire [PGT_QUEUE_WIDTH-1:0] gold_abort_release_queue;
  wire [PGT_QUEUE_WIDTH-1:0] gate_abort_release_queue;
  wire [PGT_CELL_WIDTH-1:0] gold_abort_release_first;
  wire [PGT_CELL_WIDTH-1:0] gate_abort_release_first;
  wire [PGT_CELL_COUNT_WIDTH-1:0] gold_abort_release_cells;
  wire [PGT_CELL_COUNT_WIDTH-1:0] gate_abort_release_cells;
  wire [PGT_PORTS-1:0] gold_txw_valid;
  wire [PGT_PORTS-1:0] gate_txw_valid;
  wire gold_txw_path;
  wire gate_txw_path;
  wire gold_txw_first;
  wire gate_txw_first;
  wire gold_txw_last;
  wire gate_txw_last;
  wire [PGT_WORD_WIDTH-1:0] gold_txw_data;
  wire [PGT_WORD_WIDTH-1:0] gate_txw_data;
  wire gold_txw_timed;
  wire gate_txw_timed;
  wire [PGT_RELEASE_FULL_WIDTH-1:0] gold_txw_release;
  wire [PGT_RELEASE_FULL_WIDTH-1:0] gate_txw_release;
  wire [PGT_CONTEXTS-1:0] gold_tx_frame;
  wire [PGT_CONTEXTS-1:0] gate_tx_frame;

  // Instantiate both copies, each from its own library by the configuration at the end
  pgt_buf_read gold (
      .*,
      .egr_start_ready        (gold_start_ready),
      .ctx_busy               (gold_ctx_busy),
      .ctx_timed              (gold_ctx_timed),
      .buf_deq_valid          (gold_deq_valid),
      .buf_deq_class          (gold_deq_class),
      .buf_grant_valid        (gold_grant_valid),
      .buf_grant_bank         (gold_grant_bank),
      .buf_grant_denied       (gold_grant_denied),
      .buf_bank_read_valid    (gold_bank_read_valid),
      .buf_bank_read_bank     (gold_bank_read_bank),
      .buf_bank_read_address  (gold_bank_read_address),
      .buf_link_read_enable   (gold_link_read_enable),
      .buf_link_read_address  (gold_link_read_address),
      .buf_read_release_valid (gold_read_release_valid),
      .buf_read_release_queue (gold_read_release_queue),
      .buf_read_release_first (gold_read_release_first),
      .buf_read_release_cells (gold_read_release_cells),
      .buf_abort_release_valid(gold_abort_release_valid),
      .buf_abort_release_queue(gold_abort_release_queue),
      .buf_abort_release_first(gold_abort_release_first),
      .buf_abort_release_cells(gold_abort_release_cells),
      .txw_valid              (gold_txw_valid),
      .txw_path               (gold_txw_path),
      .txw_first              (gold_txw_first),
      .txw_last               (gold_txw_last),
      .txw_data               (gold_txw_data),
      .txw_timed              (gold_txw_timed),
      .txw_release            (gold_txw_release),
      .evt_tx_frame           (gold_tx_frame)
  );

  pgt_buf_read gate (
      .*,
      .egr_start_ready        (gate_start_ready),
      .ctx_busy               (gate_ctx_busy),
      .ctx_timed              (gate_ctx_timed),
      .buf_deq_valid          (gate_deq_valid),
      .buf_deq_class          (gate_deq_class),
      .buf_grant_valid        (gate_grant_valid),
      .buf_grant_bank         (gate_grant_bank),
      .buf_grant_denied       (gate_grant_denied),
      .buf_bank_read_valid    (gate_bank_read_valid),
      .buf_bank_read_bank     (gate_bank_read_bank),
      .buf_bank_read_address  (gate_bank_read_address),
      .buf_link_read_enable   (gate_link_read_enable),
      .buf_link_read_address  (gate_link_read_address),
      .buf_read_release_valid (gate_read_release_valid),
      .buf_read_release_queue (gate_read_release_queue),
      .buf_read_release_first (gate_read_release_first),
      .buf_read_release_cells (gate_read_release_cells),
      .buf_abort_release_valid(gate_abort_release_valid),
      .buf_abort_release_queue(gate_abort_release_queue),
      .buf_abort_release_first(gate_abort_release_first),
      .buf_abort_release_cells(gate_abort_release_cells),
      .txw_valid              (gate_txw_valid),
      .txw_path               (gate_txw_path),
      .txw_first              (gate_txw_first),
      .txw_last               (gate_txw_last),
      .txw_data               (gate_txw_data),
      .txw_timed              (gate_txw_timed),
      .txw_release            (gate_txw_release),
      .evt_tx_frame           (gate_tx_frame)
  );

  // Start in reset from any register values
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Queue only frames that the receive path keeps. A longer head would wrap the word count of
  // a start to 0, which skips the link fetch of its first cell, and both copies would then
  // follow a next cell that was never loaded.
  genvar q;
  generate
    for (q = 0; q < PGT_QUEUES; q = q + 1) begin : g_queue
      always @* begin
        assume (!buf_head_valid[q] ||
                (buf_head_length[q*PGT_LENGTH_WIDTH+:PGT_LENGTH_WIDTH] <= PGT_FRAME_MAX));
      end
    end
  endgenerate

  // Mark the contexts that have loaded a frame since power-up. A register without a reset
  // holds a different value in each copy until its first load, so it is compared only
  // after that load.
  reg [PGT_CONTEXTS-1:0] loaded = {PGT_CONTEXTS{1'b0}};

  always @(posedge clk) begin
    loaded <= loaded | gold.buf_loaded;
  end

  // Compare the state of each context
  genvar c;
  generate
    for (c = 0; c < PGT_CONTEXTS; c = c + 1) begin : g_context
      wire same_control = (gold.g_context[c].buf_active == gate.g_context[c].buf_active) &&
          (gold.g_context[c].buf_left == gate.g_context[c].buf_left) &&
          (gold.g_context[c].buf_lead == gate.g_context[c].buf_lead) &&
          (gold.g_context[c].buf_word == gate.g_context[c].buf_word) &&
          (gold.g_context[c].buf_credit == gate.g_context[c].buf_credit) &&
          (gold.g_context[c].buf_frame_timed == gate.g_context[c].buf_frame_timed);
      wire same_frame = (gold.g_context[c].buf_frame_class == gate.g_context[c].buf_frame_class) &&
          (gold.g_context[c].buf_frame_first == gate.g_context[c].buf_frame_first) &&
          (gold.g_context[c].buf_frame_release == gate.g_context[c].buf_frame_release) &&
          (gold.g_context[c].buf_frame_cells == gate.g_context[c].buf_frame_cells);
      wire same_cell = gold.g_context[c].buf_current_cell == gate.g_context[c].buf_current_cell;
      wire same_next = gold.g_context[c].buf_next_cell == gate.g_context[c].buf_next_cell;

      // The next cell is needed from the link fetch at word 0 to the end of the cell
      wire link_in_s1 = gold.buf_valid_s1 && gold.buf_link_s1 && (gold.buf_ctx_s1 == c);
      wire link_in_s2 = gold.buf_valid_s2 && gold.buf_link_s2 && (gold.buf_ctx_s2 == c);
      wire beyond_cell = gold.g_context[c].buf_active &&
          (gold.g_context[c].buf_word != {PGT_CELL_WORD_WIDTH{1'b0}}) &&
          ({1'b0, gold.g_context[c].buf_left} + gold.g_context[c].buf_word > PGT_CELL_WORDS);

      always @* begin
        assert (same_control);
        assert (!gold.g_context[c].buf_active || loaded[c]);
        assert (!gold.g_context[c].buf_active || (gold.g_context[c].buf_left != 0));
        assert (!loaded[c] || same_frame);
        assert (!gold.g_context[c].buf_active || same_cell);
        assert (!link_in_s1 || (gold.g_context[c].buf_active && (gold.g_context[c].buf_word == 1)));
        assert (!link_in_s2 || !gold.g_context[c].buf_active || (gold.g_context[c].buf_word == 1) ||
                (gold.g_context[c].buf_word == 2));
        assert (!beyond_cell || link_in_s1 || link_in_s2 || same_next);
      end
    end
  endgenerate

  // Compare the read pipeline, each stage under its valid bit
  wire same_s1 = (gold.buf_ctx_s1 == gate.buf_ctx_s1) &&
      (gold.buf_first_s1 == gate.buf_first_s1) && (gold.buf_last_s1 == gate.buf_last_s1) &&
      (gold.buf_link_s1 == gate.buf_link_s1) && (gold.buf_cell_s1 == gate.buf_cell_s1) &&
      (gold.buf_bank_read_bank == gate.buf_bank_read_bank) &&
      (gold.buf_bank_read_address == gate.buf_bank_read_address);
  wire same_s2 = (gold.buf_ctx_s2 == gate.buf_ctx_s2) &&
      (gold.buf_first_s2 == gate.buf_first_s2) && (gold.buf_last_s2 == gate.buf_last_s2) &&
      (gold.buf_link_s2 == gate.buf_link_s2);
  wire same_out = (gold.buf_out_ctx == gate.buf_out_ctx) &&
      (gold.buf_out_first == gate.buf_out_first) && (gold.buf_out_last == gate.buf_out_last) &&
      (gold.txw_data == gate.txw_data);

  always @* begin
    assert (gold.buf_rr_next == gate.buf_rr_next);
    assert (gold.buf_valid_s1 == gate.buf_valid_s1);
    assert (!gold.buf_valid_s1 || (same_s1 && loaded[gold.buf_ctx_s1]));
    assert (gold.buf_valid_s2 == gate.buf_valid_s2);
    assert (!gold.buf_valid_s2 || (same_s2 && loaded[gold.buf_ctx_s2]));
    assert (gold.buf_out_valid == gate.buf_out_valid);
    assert (!gold.buf_out_valid || same_out);
  end

  // Compare what leaves the engine, each field under its valid bit
  always @* begin
    assert (gold_start_ready == gate_start_ready);
    assert (gold_ctx_busy == gate_ctx_busy);
    assert (gold_ctx_timed == gate_ctx_timed);
    assert (gold_deq_valid == gate_deq_valid);
    assert (gold_deq_class == gate_deq_class);
    assert (gold_grant_valid == gate_grant_valid);
    assert (!gold_grant_valid || (gold_grant_bank == gate_grant_bank));
    assert (gold_grant_denied == gate_grant_denied);
    assert (gold_bank_read_valid == gate_bank_read_valid);
    assert (!gold_bank_read_valid || ((gold_bank_read_bank == gate_bank_read_bank) &&
                                      (gold_bank_read_address == gate_bank_read_address)));
    assert (gold_link_read_enable == gate_link_read_enable);
    assert (!gold_link_read_enable || (gold_link_read_address == gate_link_read_address));
    assert (gold_read_release_valid == gate_read_release_valid);
    assert (!gold_read_release_valid ||
            ((gold_read_release_queue == gate_read_release_queue) &&
             (gold_read_release_first == gate_read_release_first) &&
             (gold_read_release_cells == gate_read_release_cells)));
    assert (gold_abort_release_valid == gate_abort_release_valid);
    assert (gold_abort_release_queue == gate_abort_release_queue);
    assert (gold_abort_release_first == gate_abort_release_first);
    assert (gold_abort_release_cells == gate_abort_release_cells);
    assert (gold_txw_valid == gate_txw_valid);
    assert (!(|gold_txw_valid) || ((gold_txw_path == gate_txw_path) &&
                                   (gold_txw_first == gate_txw_first) &&
                                   (gold_txw_last == gate_txw_last) &&
                                   (gold_txw_data == gate_txw_data)));
    assert (gold_txw_timed == gate_txw_timed);
    assert (gold_txw_release == gate_txw_release);
    assert (gold_tx_frame == gate_tx_frame);
  end

  // Show a header word and a last word leaving after a reset
  always @* begin
    cover (started && rst_n && (|gold_txw_valid) && gold_txw_first);
    cover (started && rst_n && (|gold_txw_valid) && gold_txw_last && !gold_txw_first);
  end

endmodule

config pgt_buf_read_lockstep_config;
  design work.pgt_buf_read_lockstep;
  instance pgt_buf_read_lockstep.gold liblist gold;
  instance pgt_buf_read_lockstep.gate liblist gate;
endconfig
