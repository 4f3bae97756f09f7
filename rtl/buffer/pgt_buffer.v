// Shared buffer manager

module pgt_buffer (
    clk,
    rst_n,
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
    cmt_valid,
    cmt_ready,
    cmt_data,
    q_nonempty,
    q_head_len,
    q_head_rtag,
    q_head_seq_valid,
    egr_start_valid,
    egr_start_ready,
    egr_start_class,
    egr_start_path,
    egr_start_timed,
    egr_start_release,
    ctx_busy,
    ctx_timed,
    txw_valid,
    txw_path,
    txw_first,
    txw_last,
    txw_data,
    txw_timed,
    txw_release,
    txw_credit,
    txb_abort,
    cfg_port_enable,
    cfg_queue_threshold,
    cfg_bank_low,
    cfg_bank_high,
    cfg_bank_wake_lead,
    cfg_bank_holdoff,
    bank_sleep,
    bank_usable,
    buf_busy,
    free_cells,
    free_desc,
    evt_drop_queue,
    evt_drop_desc,
    evt_drop_no_port,
    evt_tx_frame
);

  `include "pgt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire [PGT_PORTS-1:0] alc_req;
  input wire [PGT_PORTS-1:0] alc_first;
  input wire [PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_prev;
  output wire [PGT_PORTS-1:0] alc_ack;
  output wire [PGT_PORTS-1:0] alc_ok;
  output wire [PGT_PORTS*PGT_CELL_WIDTH-1:0] alc_cell;

  input wire [PGT_PORTS-1:0] bwr_valid;
  output wire [PGT_PORTS-1:0] bwr_ready;
  input wire [PGT_PORTS*PGT_WORD_ADDR_WIDTH-1:0] bwr_addr;
  input wire [PGT_PORTS*PGT_WORD_WIDTH-1:0] bwr_data;

  input wire cmt_valid;
  output wire cmt_ready;
  input wire [PGT_CMT_WIDTH-1:0] cmt_data;

  output wire [PGT_QUEUES-1:0] q_nonempty;
  output wire [PGT_QUEUES*PGT_LENGTH_WIDTH-1:0] q_head_len;
  output wire [PGT_QUEUES-1:0] q_head_rtag;
  output wire [PGT_QUEUES-1:0] q_head_seq_valid;

  input wire [PGT_PORTS-1:0] egr_start_valid;
  output wire [PGT_PORTS-1:0] egr_start_ready;
  input wire [PGT_PORTS*PGT_CLASS_WIDTH-1:0] egr_start_class;
  input wire [PGT_PORTS-1:0] egr_start_path;
  input wire [PGT_PORTS-1:0] egr_start_timed;
  input wire [PGT_PORTS*PGT_RELEASE_FULL_WIDTH-1:0] egr_start_release;
  output wire [PGT_PORTS*PGT_PATHS-1:0] ctx_busy;
  output wire [PGT_PORTS*PGT_PATHS-1:0] ctx_timed;

  output wire [PGT_PORTS-1:0] txw_valid;
  output wire txw_path;
  output wire txw_first;
  output wire txw_last;
  output wire [PGT_WORD_WIDTH-1:0] txw_data;
  output wire txw_timed;
  output wire [PGT_RELEASE_FULL_WIDTH-1:0] txw_release;
  input wire [PGT_PORTS*PGT_PATHS-1:0] txw_credit;
  input wire [PGT_PORTS-1:0] txb_abort;

  input wire [PGT_PORTS-1:0] cfg_port_enable;
  input wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] cfg_queue_threshold;
  input wire [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_low;
  input wire [PGT_FREE_CELLS_WIDTH-1:0] cfg_bank_high;
  input wire [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_wake_lead;
  input wire [PGT_BANK_TIMER_WIDTH-1:0] cfg_bank_holdoff;

  output wire [PGT_BANKS-1:0] bank_sleep;
  output wire [PGT_BANKS-1:0] bank_usable;
  output wire buf_busy;
  output wire [PGT_FREE_CELLS_WIDTH-1:0] free_cells;
  output wire [PGT_FREE_DESC_WIDTH-1:0] free_desc;

  output wire [PGT_PORTS-1:0] evt_drop_queue;
  output wire [PGT_PORTS-1:0] evt_drop_desc;
  output wire [PGT_PORTS-1:0] evt_drop_no_port;
  output wire [PGT_PORTS*PGT_PATHS-1:0] evt_tx_frame;

  reg  [                       PGT_PORTS-1:0] buf_port_enable;
  reg  [                       PGT_PORTS-1:0] buf_abort;
  wire [                       PGT_PORTS-1:0] buf_start_valid;
  wire [                       PGT_PORTS-1:0] buf_start_ready;

  wire                                        buf_link_write_valid;
  wire [                  PGT_CELL_WIDTH-1:0] buf_link_write_address;
  wire [                  PGT_CELL_WIDTH-1:0] buf_link_write_data;
  wire                                        buf_read_link_enable;
  wire [                  PGT_CELL_WIDTH-1:0] buf_read_link_address;
  wire [                  PGT_CELL_WIDTH-1:0] buf_read_link_data;
  wire                                        buf_free_link_enable;
  wire [                  PGT_CELL_WIDTH-1:0] buf_free_link_address;
  wire [                  PGT_CELL_WIDTH-1:0] buf_free_link_data;

  wire                                        buf_cell_free_valid;
  wire [                  PGT_CELL_WIDTH-1:0] buf_cell_free;
  wire                                        buf_free_room;

  wire                                        buf_hdr_valid;
  wire [             PGT_WORD_ADDR_WIDTH-1:0] buf_hdr_addr;
  wire [                  PGT_WORD_WIDTH-1:0] buf_hdr_data;
  wire                                        buf_hdr_done;
  wire [                       PGT_PORTS-1:0] buf_hold_full;
  wire [                       PGT_PORTS-1:0] buf_hold_taken;
  wire                                        buf_pick_valid;
  wire [                  PGT_BANK_WIDTH-1:0] buf_pick_bank;
  wire                                        buf_pick_wins;
  // Waived: the write arbiter no longer reads the grant, which stays visible
  // for the count of contested banks
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                        buf_grant_valid;
  wire [                  PGT_BANK_WIDTH-1:0] buf_grant_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                        buf_grant_denied;
  wire                                        buf_bank_write_valid;
  wire [                  PGT_BANK_WIDTH-1:0] buf_bank_write_bank;
  wire [             PGT_BANK_ADDR_WIDTH-1:0] buf_bank_write_address;
  wire [                  PGT_WORD_WIDTH-1:0] buf_bank_write_data;
  wire                                        buf_bank_read_valid;
  wire [                  PGT_BANK_WIDTH-1:0] buf_bank_read_bank;
  wire [             PGT_BANK_ADDR_WIDTH-1:0] buf_bank_read_address;
  wire [                  PGT_WORD_WIDTH-1:0] buf_bank_read_data;

  wire                                        buf_reserve_valid;
  wire [                 PGT_CLASS_WIDTH-1:0] buf_reserve_class;
  wire [                       PGT_PORTS-1:0] buf_reserve_mask;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_reserve_cells;
  wire [PGT_QUEUES*PGT_QUEUE_CELLS_WIDTH-1:0] buf_queue_cells;

  wire                                        buf_commit_op_valid;
  wire                                        buf_commit_op_ready;
  wire                                        buf_commit_op_set;
  wire [                  PGT_CELL_WIDTH-1:0] buf_commit_op_first;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_commit_op_cells;
  wire [              PGT_REFCOUNT_WIDTH-1:0] buf_commit_op_count;

  wire                                        buf_enq_valid;
  wire                                        buf_enq_ready;
  wire [                 PGT_QUEUE_WIDTH-1:0] buf_enq_queue;
  wire [                  PGT_CELL_WIDTH-1:0] buf_enq_first;
  wire [                PGT_LENGTH_WIDTH-1:0] buf_enq_length;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_enq_cells;
  wire                                        buf_enq_rtag;
  wire                                        buf_enq_seq_valid;

  wire [                       PGT_PORTS-1:0] buf_deq_valid;
  wire [       PGT_PORTS*PGT_CLASS_WIDTH-1:0] buf_deq_class;
  wire [       PGT_QUEUES*PGT_CELL_WIDTH-1:0] buf_head_first;
  wire [ PGT_QUEUES*PGT_CELL_COUNT_WIDTH-1:0] buf_head_cells;

  wire                                        buf_read_release_valid;
  wire [                 PGT_QUEUE_WIDTH-1:0] buf_read_release_queue;
  wire [                  PGT_CELL_WIDTH-1:0] buf_read_release_first;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_read_release_cells;
  wire                                        buf_abort_release_valid;
  wire                                        buf_abort_release_ready;
  wire [                 PGT_QUEUE_WIDTH-1:0] buf_abort_release_queue;
  wire [                  PGT_CELL_WIDTH-1:0] buf_abort_release_first;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_abort_release_cells;
  wire                                        buf_flush_release_valid;
  wire                                        buf_flush_release_ready;
  wire [                 PGT_QUEUE_WIDTH-1:0] buf_flush_release_queue;
  wire [                  PGT_CELL_WIDTH-1:0] buf_flush_release_first;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_flush_release_cells;
  wire                                        buf_release_valid;
  wire [                 PGT_QUEUE_WIDTH-1:0] buf_release_queue;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_release_cells;
  wire                                        buf_free_push_valid;
  wire [                  PGT_CELL_WIDTH-1:0] buf_free_push_first;
  wire [            PGT_CELL_COUNT_WIDTH-1:0] buf_free_push_cells;
  wire                                        buf_bank_busy;

  // Register the port controls
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_port_enable <= {PGT_PORTS{1'b0}};
      buf_abort       <= {PGT_PORTS{1'b0}};
    end else begin
      buf_port_enable <= cfg_port_enable;
      buf_abort       <= txb_abort;
    end
  end

  // Cell allocation and links
  pgt_buf_alloc u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alc_req               (alc_req),
      .alc_first             (alc_first),
      .alc_prev              (alc_prev),
      .alc_ack               (alc_ack),
      .alc_ok                (alc_ok),
      .alc_cell              (alc_cell),
      .buf_free_valid        (buf_cell_free_valid),
      .buf_free_cell         (buf_cell_free),
      .buf_link_write_valid  (buf_link_write_valid),
      .buf_link_write_address(buf_link_write_address),
      .buf_link_write_data   (buf_link_write_data),
      .cfg_bank_low          (cfg_bank_low),
      .cfg_bank_high         (cfg_bank_high),
      .cfg_bank_wake_lead    (cfg_bank_wake_lead),
      .cfg_bank_holdoff      (cfg_bank_holdoff),
      .bank_sleep            (bank_sleep),
      .bank_usable           (bank_usable),
      .bank_busy             (buf_bank_busy),
      .free_cells            (free_cells)
  );

  // Give the read engine and the free walker a copy of the links each, so
  // both can follow a chain every cycle
  pgt_ram_1r1w #(
      .WIDTH     (PGT_CELL_WIDTH),
      .DEPTH     (PGT_CELLS),
      .ADDR_WIDTH(PGT_CELL_WIDTH)
  ) u_read_link (
      .clk          (clk),
      .write_enable (buf_link_write_valid),
      .write_address(buf_link_write_address),
      .write_data   (buf_link_write_data),
      .read_enable  (buf_read_link_enable),
      .read_address (buf_read_link_address),
      .read_data    (buf_read_link_data)
  );

  pgt_ram_1r1w #(
      .WIDTH     (PGT_CELL_WIDTH),
      .DEPTH     (PGT_CELLS),
      .ADDR_WIDTH(PGT_CELL_WIDTH)
  ) u_free_link (
      .clk          (clk),
      .write_enable (buf_link_write_valid),
      .write_address(buf_link_write_address),
      .write_data   (buf_link_write_data),
      .read_enable  (buf_free_link_enable),
      .read_address (buf_free_link_address),
      .read_data    (buf_free_link_data)
  );

  // Word writes and banks
  pgt_buf_write_arb u_write_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .bwr_valid        (bwr_valid),
      .bwr_ready        (bwr_ready),
      .bwr_addr         (bwr_addr),
      .bwr_data         (bwr_data),
      .buf_hdr_valid    (buf_hdr_valid),
      .buf_hdr_addr     (buf_hdr_addr),
      .buf_hdr_data     (buf_hdr_data),
      .buf_hdr_done     (buf_hdr_done),
      .buf_pick_valid   (buf_pick_valid),
      .buf_pick_bank    (buf_pick_bank),
      .buf_pick_wins    (buf_pick_wins),
      .buf_read_denied  (buf_grant_denied),
      .buf_write_valid  (buf_bank_write_valid),
      .buf_write_bank   (buf_bank_write_bank),
      .buf_write_address(buf_bank_write_address),
      .buf_write_data   (buf_bank_write_data),
      .buf_hold_full    (buf_hold_full),
      .buf_hold_taken   (buf_hold_taken)
  );

  pgt_buf_banks u_banks (
      .clk              (clk),
      .rst_n            (rst_n),
      .buf_write_valid  (buf_bank_write_valid),
      .buf_write_bank   (buf_bank_write_bank),
      .buf_write_address(buf_bank_write_address),
      .buf_write_data   (buf_bank_write_data),
      .buf_read_valid   (buf_bank_read_valid),
      .buf_read_bank    (buf_bank_read_bank),
      .buf_read_address (buf_bank_read_address),
      .bank_sleep       (bank_sleep),
      .buf_read_data    (buf_bank_read_data)
  );

  // Commits
  pgt_buf_commit u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmt_valid          (cmt_valid),
      .cmt_ready          (cmt_ready),
      .cmt_data           (cmt_data),
      .buf_port_enable    (buf_port_enable),
      .buf_abort          (buf_abort),
      .buf_hold_full      (buf_hold_full),
      .buf_hold_taken     (buf_hold_taken),
      .buf_queue_cells    (buf_queue_cells),
      .cfg_queue_threshold(cfg_queue_threshold),
      .free_desc          (free_desc),
      .buf_reserve_valid  (buf_reserve_valid),
      .buf_reserve_class  (buf_reserve_class),
      .buf_reserve_mask   (buf_reserve_mask),
      .buf_reserve_cells  (buf_reserve_cells),
      .buf_hdr_valid      (buf_hdr_valid),
      .buf_hdr_addr       (buf_hdr_addr),
      .buf_hdr_data       (buf_hdr_data),
      .buf_hdr_done       (buf_hdr_done),
      .buf_op_valid       (buf_commit_op_valid),
      .buf_op_ready       (buf_commit_op_ready),
      .buf_op_set         (buf_commit_op_set),
      .buf_op_first       (buf_commit_op_first),
      .buf_op_cells       (buf_commit_op_cells),
      .buf_op_count       (buf_commit_op_count),
      .buf_enq_valid      (buf_enq_valid),
      .buf_enq_ready      (buf_enq_ready),
      .buf_enq_queue      (buf_enq_queue),
      .buf_enq_first      (buf_enq_first),
      .buf_enq_length     (buf_enq_length),
      .buf_enq_cells      (buf_enq_cells),
      .buf_enq_rtag       (buf_enq_rtag),
      .buf_enq_seq_valid  (buf_enq_seq_valid),
      .evt_drop_queue     (evt_drop_queue),
      .evt_drop_desc      (evt_drop_desc),
      .evt_drop_no_port   (evt_drop_no_port)
  );

  // Queues and descriptors
  pgt_buf_queues u_queues (
      .clk               (clk),
      .rst_n             (rst_n),
      .buf_port_enable   (buf_port_enable),
      .buf_reserve_valid (buf_reserve_valid),
      .buf_reserve_class (buf_reserve_class),
      .buf_reserve_mask  (buf_reserve_mask),
      .buf_reserve_cells (buf_reserve_cells),
      .buf_enq_valid     (buf_enq_valid),
      .buf_enq_ready     (buf_enq_ready),
      .buf_enq_queue     (buf_enq_queue),
      .buf_enq_first     (buf_enq_first),
      .buf_enq_length    (buf_enq_length),
      .buf_enq_cells     (buf_enq_cells),
      .buf_enq_rtag      (buf_enq_rtag),
      .buf_enq_seq_valid (buf_enq_seq_valid),
      .buf_deq_valid     (buf_deq_valid),
      .buf_deq_class     (buf_deq_class),
      .buf_release_valid (buf_release_valid),
      .buf_release_queue (buf_release_queue),
      .buf_release_cells (buf_release_cells),
      .buf_flush_valid   (buf_flush_release_valid),
      .buf_flush_ready   (buf_flush_release_ready),
      .buf_flush_queue   (buf_flush_release_queue),
      .buf_flush_first   (buf_flush_release_first),
      .buf_flush_cells   (buf_flush_release_cells),
      .buf_head_valid    (q_nonempty),
      .buf_head_first    (buf_head_first),
      .buf_head_length   (q_head_len),
      .buf_head_cells    (buf_head_cells),
      .buf_head_rtag     (q_head_rtag),
      .buf_head_seq_valid(q_head_seq_valid),
      .buf_queue_cells   (buf_queue_cells),
      .free_desc         (free_desc)
  );

  // Refuse a start in the cycle the port enable falls. The read engine works
  // from the registered enable, which is still high in that cycle.
  assign buf_start_valid = egr_start_valid & cfg_port_enable;
  assign egr_start_ready = buf_start_ready & cfg_port_enable;

  // Read engine
  pgt_buf_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_port_enable        (buf_port_enable),
      .buf_abort              (buf_abort),
      .txb_abort              (txb_abort),
      .buf_room               (buf_free_room),
      .egr_start_valid        (buf_start_valid),
      .egr_start_ready        (buf_start_ready),
      .egr_start_class        (egr_start_class),
      .egr_start_path         (egr_start_path),
      .egr_start_timed        (egr_start_timed),
      .egr_start_release      (egr_start_release),
      .ctx_busy               (ctx_busy),
      .ctx_timed              (ctx_timed),
      .buf_head_valid         (q_nonempty),
      .buf_head_first         (buf_head_first),
      .buf_head_length        (q_head_len),
      .buf_head_cells         (buf_head_cells),
      .buf_deq_valid          (buf_deq_valid),
      .buf_deq_class          (buf_deq_class),
      .buf_pick_valid         (buf_pick_valid),
      .buf_pick_bank          (buf_pick_bank),
      .buf_pick_wins          (buf_pick_wins),
      .buf_grant_valid        (buf_grant_valid),
      .buf_grant_bank         (buf_grant_bank),
      .buf_grant_denied       (buf_grant_denied),
      .buf_bank_read_valid    (buf_bank_read_valid),
      .buf_bank_read_bank     (buf_bank_read_bank),
      .buf_bank_read_address  (buf_bank_read_address),
      .buf_bank_read_data     (buf_bank_read_data),
      .buf_link_read_enable   (buf_read_link_enable),
      .buf_link_read_address  (buf_read_link_address),
      .buf_link_read_data     (buf_read_link_data),
      .buf_read_release_valid (buf_read_release_valid),
      .buf_read_release_queue (buf_read_release_queue),
      .buf_read_release_first (buf_read_release_first),
      .buf_read_release_cells (buf_read_release_cells),
      .buf_abort_release_valid(buf_abort_release_valid),
      .buf_abort_release_ready(buf_abort_release_ready),
      .buf_abort_release_queue(buf_abort_release_queue),
      .buf_abort_release_first(buf_abort_release_first),
      .buf_abort_release_cells(buf_abort_release_cells),
      .txw_credit             (txw_credit),
      .txw_valid              (txw_valid),
      .txw_path               (txw_path),
      .txw_first              (txw_first),
      .txw_last               (txw_last),
      .txw_data               (txw_data),
      .txw_timed              (txw_timed),
      .txw_release            (txw_release),
      .evt_tx_frame           (evt_tx_frame)
  );

  // Reference counts and the free walker
  pgt_buf_refcount u_refcount (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_read_release_valid (buf_read_release_valid),
      .buf_read_release_queue (buf_read_release_queue),
      .buf_read_release_first (buf_read_release_first),
      .buf_read_release_cells (buf_read_release_cells),
      .buf_commit_op_valid    (buf_commit_op_valid),
      .buf_commit_op_ready    (buf_commit_op_ready),
      .buf_commit_op_set      (buf_commit_op_set),
      .buf_commit_op_first    (buf_commit_op_first),
      .buf_commit_op_cells    (buf_commit_op_cells),
      .buf_commit_op_count    (buf_commit_op_count),
      .buf_abort_release_valid(buf_abort_release_valid),
      .buf_abort_release_ready(buf_abort_release_ready),
      .buf_abort_release_queue(buf_abort_release_queue),
      .buf_abort_release_first(buf_abort_release_first),
      .buf_abort_release_cells(buf_abort_release_cells),
      .buf_flush_release_valid(buf_flush_release_valid),
      .buf_flush_release_ready(buf_flush_release_ready),
      .buf_flush_release_queue(buf_flush_release_queue),
      .buf_flush_release_first(buf_flush_release_first),
      .buf_flush_release_cells(buf_flush_release_cells),
      .buf_room               (buf_free_room),
      .buf_release_valid      (buf_release_valid),
      .buf_release_queue      (buf_release_queue),
      .buf_release_cells      (buf_release_cells),
      .buf_free_push_valid    (buf_free_push_valid),
      .buf_free_push_first    (buf_free_push_first),
      .buf_free_push_cells    (buf_free_push_cells)
  );

  pgt_buf_free u_free (
      .clk                  (clk),
      .rst_n                (rst_n),
      .buf_push_valid       (buf_free_push_valid),
      .buf_push_first       (buf_free_push_first),
      .buf_push_cells       (buf_free_push_cells),
      .buf_room             (buf_free_room),
      .buf_link_read_enable (buf_free_link_enable),
      .buf_link_read_address(buf_free_link_address),
      .buf_link_read_data   (buf_free_link_data),
      .buf_free_valid       (buf_cell_free_valid),
      .buf_free_cell        (buf_cell_free)
  );

  // Report work in flight for the clock enable. The stages between these
  // valids are covered by the hold time of the enable.
  assign buf_busy = buf_bank_busy | cmt_valid | buf_reserve_valid | buf_hdr_valid |
      buf_commit_op_valid | buf_enq_valid | (|buf_hold_full) | buf_pick_valid |
      buf_bank_read_valid | buf_link_write_valid | (|ctx_busy) | (|txw_valid) | (|alc_ack) |
      buf_read_release_valid | buf_abort_release_valid | buf_flush_release_valid |
      buf_release_valid | buf_free_push_valid | buf_cell_free_valid | !buf_free_room |
      (|evt_tx_frame) | (|evt_drop_queue) | (|evt_drop_desc) | (|evt_drop_no_port) |
      (buf_port_enable != cfg_port_enable) | (buf_abort != txb_abort);

endmodule
