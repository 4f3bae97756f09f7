// Read grant latency harness

module pgt_read_grant_formal (
    input wire [     7:0] port_enable,
    input wire [     7:0] tx_abort,
    input wire            room,
    input wire [     7:0] start_valid,
    input wire [    23:0] start_class,
    input wire [     7:0] start_path,
    input wire [     7:0] start_timed,
    input wire [    63:0] head_valid,
    input wire [ 64*6-1:0] head_first,
    input wire [64*10-1:0] length_offer,
    input wire [ 64*4-1:0] head_cells,
    input wire            pick_valid,
    input wire [     2:0] pick_bank,
    input wire            pick_offer,
    input wire [   127:0] read_data,
    input wire [     9:0] link_data,
    input wire            release_ready,
    input wire [    15:0] credit_offer,
    input wire            clk
);

  `include "pgt_defs.vh"

  // Express path of port 3, and the figures of the start latency
  localparam integer WATCH_PORT = 3;
  localparam integer WATCH = 2 * WATCH_PORT;
  localparam [7:0] GRANT_BOUND = 8'd218;
  localparam [6:0] LOSS_BUDGET = 7'd100;

  reg                rst_n = 1'b0;
  reg                watching = 1'b0;
  reg  [        7:0] elapsed = 8'd0;
  reg  [        6:0] losses = 7'd0;
  wire [       10:0] head_length        [0:63];
  wire [   64*11-1:0] head_length_flat;
  wire               pick_wins;
  wire [       15:0] credit;
  wire [        7:0] abort;
  genvar queue;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Keep every stored frame between 60 and 1,083 bytes
  for (queue = 0; queue < 64; queue = queue + 1) begin : g_length
    assign head_length_flat[queue*11+:11] = {1'b0, length_offer[queue*10+:10]} + 11'd60;
  end

  // Abort no port, because a port reset that cuts a frame lets its path start
  // again without reading the frame out, which the L_max derivation leaves
  // out. Return a credit only for a word the watched FIFO holds.
  assign abort = 8'd0;
  assign credit = credit_offer &
      ~({15'd0, u_read.g_context[WATCH].buf_credit >= PGT_TXF_CREDITS[4:0]} << WATCH);

  // Let the write port win against the watched context only within the loss budget
  wire watched_bank = u_read.g_context[WATCH].buf_current_cell[5-:3] == pick_bank;
  assign pick_wins = pick_offer && !(watching && watched_bank && losses == LOSS_BUDGET);

  wire [  7:0] start_ready;
  wire [ 15:0] ctx_busy;
  wire [ 15:0] ctx_timed;
  wire [  7:0] deq_valid;
  wire [ 23:0] deq_class;
  wire         grant_valid;
  wire [  2:0] grant_bank;
  wire         grant_denied;
  wire         bank_read_valid;
  wire [  2:0] bank_read_bank;
  wire [  9:0] bank_read_address;
  wire         link_read_enable;
  wire [  9:0] link_read_address;
  wire         read_release_valid;
  wire [  5:0] read_release_queue;
  wire [  9:0] read_release_first;
  wire [  3:0] read_release_cells;
  wire         abort_release_valid;
  wire [  5:0] abort_release_queue;
  wire [  9:0] abort_release_first;
  wire [  3:0] abort_release_cells;
  wire [  7:0] txw_valid;
  wire         txw_path;
  wire         txw_first;
  wire         txw_last;
  wire [127:0] txw_data;
  wire         txw_timed;
  wire [ 30:0] txw_release;
  wire [ 15:0] tx_frame;

  pgt_buf_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_port_enable        (port_enable),
      .buf_abort              (abort),
      .txb_abort              (tx_abort),
      .buf_room               (room),
      .egr_start_valid        (start_valid),
      .egr_start_ready        (start_ready),
      .egr_start_class        (start_class),
      .egr_start_path         (start_path),
      .egr_start_timed        (start_timed),
      .egr_start_release      (248'd0),
      .ctx_busy               (ctx_busy),
      .ctx_timed              (ctx_timed),
      .buf_head_valid         (head_valid),
      .buf_head_first         (head_first),
      .buf_head_length        (head_length_flat),
      .buf_head_cells         (head_cells),
      .buf_deq_valid          (deq_valid),
      .buf_deq_class          (deq_class),
      .buf_pick_valid         (pick_valid),
      .buf_pick_bank          (pick_bank),
      .buf_pick_wins          (pick_wins),
      .buf_grant_valid        (grant_valid),
      .buf_grant_bank         (grant_bank),
      .buf_grant_denied       (grant_denied),
      .buf_bank_read_valid    (bank_read_valid),
      .buf_bank_read_bank     (bank_read_bank),
      .buf_bank_read_address  (bank_read_address),
      .buf_bank_read_data     (read_data),
      .buf_link_read_enable   (link_read_enable),
      .buf_link_read_address  (link_read_address),
      .buf_link_read_data     (link_data),
      .buf_read_release_valid (read_release_valid),
      .buf_read_release_queue (read_release_queue),
      .buf_read_release_first (read_release_first),
      .buf_read_release_cells (read_release_cells),
      .buf_abort_release_valid(abort_release_valid),
      .buf_abort_release_ready(release_ready),
      .buf_abort_release_queue(abort_release_queue),
      .buf_abort_release_first(abort_release_first),
      .buf_abort_release_cells(abort_release_cells),
      .txw_credit             (credit),
      .txw_valid              (txw_valid),
      .txw_path               (txw_path),
      .txw_first              (txw_first),
      .txw_last               (txw_last),
      .txw_data               (txw_data),
      .txw_timed              (txw_timed),
      .txw_release            (txw_release),
      .evt_tx_frame           (tx_frame)
  );

  // Watch an express start whose FIFO has room for its first two words
  wire watch_start = u_read.buf_loaded[WATCH] &&
      (u_read.g_context[WATCH].buf_credit >= 5'd2);
  wire opening = u_read.buf_ctx_opening[WATCH] && u_read.buf_busy[WATCH];
  wire lost = u_read.buf_base[WATCH] && u_read.buf_blocked[WATCH];

  always @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watch_start) begin
      watching <= 1'b1;
      elapsed  <= 8'd0;
      losses   <= 7'd0;
    end else if (watching) begin
      watching <= opening;
      if (elapsed != 8'hff) elapsed <= elapsed + 8'd1;
      if (lost) losses <= losses + 7'd1;
    end
  end

  // Grant the header and first data word within the read grant step
  wire in_time = !(watching && opening && elapsed >= GRANT_BOUND);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) assert (in_time);
  end

  always @(posedge clk) begin
    cover (watching && !opening && elapsed > 8'd8);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) in_time);
`endif

endmodule
