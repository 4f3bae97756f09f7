// Start handshake harness

module pgt_start_ready_formal (
    input wire        enable_offer,
    input wire        abort_offer,
    input wire [ 7:0] head_offer,
    input wire [87:0] length_offer,
    input wire [ 7:0] rtag_offer,
    input wire [ 7:0] seq_valid_offer,
    input wire [ 7:0] open_offer,
    input wire [ 7:0] open_early,
    input wire [87:0] close_report,
    input wire        hold_offer,
    input wire [10:0] hold_report,
    input wire [ 7:0] close_lpi,
    input wire        backbone,
    input wire [ 7:0] path_map,
    input wire        preempt,
    input wire [ 6:0] other_valid,
    input wire [20:0] other_class,
    input wire [ 6:0] other_path,
    input wire [55:0] other_heads,
    input wire [ 6:0] other_port_enable,
    input wire [ 6:0] other_abort,
    input wire        room,
    input wire        pick_valid,
    input wire [ 2:0] pick_bank,
    input wire        pick_wins,
    input wire        release_ready,
    input wire [15:0] credit_offer,
    input wire        clk
);

  `include "pgt_defs.vh"

  // Port 0 runs the real selector, the other ports offer anything
  localparam integer UNTIL_WIDTH = 11;

  reg            rst_n = 1'b0;
  reg            enable_q = 1'b0;
  reg            abort_q = 1'b0;
  reg     [ 7:0] head_valid = 8'd0;
  reg     [87:0] head_length;
  reg     [ 7:0] head_rtag;
  reg     [ 7:0] head_seq_valid;
  wire           abort;
  wire    [ 7:0] port_enable;
  wire    [ 7:0] port_abort;
  wire    [ 7:0] dequeued;
  wire    [ 7:0] head_free;
  integer        index;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Register the enable and the abort as the buffer does. The transmit bridge
  // copies the enable into a flop of its own and holds its core side in reset
  // while that copy is low, so a disabled cycle raises the abort in the next.
  // One flop stands for both copies, which take the same input.
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      enable_q <= enable_offer;
      abort_q  <= abort;
    end
  end

  assign abort = !rst_n || abort_offer || !enable_q;
  assign port_enable = {other_port_enable, enable_q};
  assign port_abort = {other_abort, abort_q};

  // Let a head of port 0 change only while its queue is empty, at its
  // dequeue, or while the buffer sees the port disabled and may flush it
  always @(posedge clk) begin
    for (index = 0; index < 8; index = index + 1) begin
      if (!rst_n) begin
        head_valid[index] <= 1'b0;
      end else if (head_free[index]) begin
        head_valid[index] <= head_offer[index];
        head_length[index*11+:11] <= length_offer[index*11+:11];
        head_rtag[index] <= rtag_offer[index];
        head_seq_valid[index] <= seq_valid_offer[index];
      end
    end
  end

  assign head_free = ~head_valid | dequeued | {8{!enable_q}};

  wire         start_valid;
  wire         start_ready;
  wire [  2:0] start_class;
  wire         start_path;
  wire         start_timed;
  wire [ 77:0] start_release;
  wire         busy;
  wire [  7:0] start_ready_all;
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
  wire [ 77:0] txw_release;
  wire [ 15:0] tx_frame;

  assign start_ready = start_ready_all[0];
  assign dequeued = deq_valid[0] ? (8'd1 << deq_class[2:0]) : 8'd0;

  pgt_egress_select #(
      .XG(1),
      .UNTIL_WIDTH(UNTIL_WIDTH)
  ) u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .q_nonempty      (head_valid),
      .q_head_len      (head_length),
      .q_head_rtag     (head_rtag),
      .q_head_seq_valid(head_seq_valid),
      .ctx_busy        (ctx_busy[1:0]),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_class     (start_class),
      .start_path      (start_path),
      .start_timed     (start_timed),
      .start_release   (start_release),
      .cfg_port_enable (enable_offer),
      .cfg_backbone    (backbone),
      .cfg_path_map    (path_map),
      .preempt_active  (preempt),
      .abort           (abort),
      .gsc_open        (open_offer),
      .gsc_open_early  (open_early),
      .gsc_open_time   (31'd0),
      .gsc_until_close (close_report),
      .gsc_hold        (hold_offer),
      .gsc_until_hold  (hold_report),
      .gsc_close_lpi   (close_lpi),
      .ptp_time        (80'd0),
      .busy            (busy)
  );

  pgt_buf_read u_read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .buf_port_enable        (port_enable),
      .buf_abort              (port_abort),
      .txb_abort              ({other_abort, abort}),
      .buf_room               (room),
      .egr_start_valid        ({other_valid, start_valid}),
      .egr_start_ready        (start_ready_all),
      .egr_start_class        ({other_class, start_class}),
      .egr_start_path         ({other_path, start_path}),
      .egr_start_timed        ({7'd0, start_timed}),
      .egr_start_release      ({546'd0, start_release}),
      .ctx_busy               (ctx_busy),
      .ctx_timed              (ctx_timed),
      .buf_head_valid         ({other_heads, head_valid}),
      .buf_head_first         (640'd0),
      .buf_head_length        ({616'd0, head_length}),
      .buf_head_cells         (256'd0),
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
      .buf_bank_read_data     (128'd0),
      .buf_link_read_enable   (link_read_enable),
      .buf_link_read_address  (link_read_address),
      .buf_link_read_data     (10'd0),
      .buf_read_release_valid (read_release_valid),
      .buf_read_release_queue (read_release_queue),
      .buf_read_release_first (read_release_first),
      .buf_read_release_cells (read_release_cells),
      .buf_abort_release_valid(abort_release_valid),
      .buf_abort_release_ready(release_ready),
      .buf_abort_release_queue(abort_release_queue),
      .buf_abort_release_first(abort_release_first),
      .buf_abort_release_cells(abort_release_cells),
      .txw_credit             (credit_offer),
      .txw_valid              (txw_valid),
      .txw_path               (txw_path),
      .txw_first              (txw_first),
      .txw_last               (txw_last),
      .txw_data               (txw_data),
      .txw_timed              (txw_timed),
      .txw_release            (txw_release),
      .evt_tx_frame           (tx_frame)
  );

  // The buffer takes every offer of an enabled port that is not aborting, in
  // its own registered view and in the selector's
  wire taken = !start_valid || !enable_q || abort_q || start_ready;
  wire taken_seen = !start_valid || u_select.egr_abort_q || start_ready;

  // An offer stands for one cycle
  reg  offer_before = 1'b0;

  always @(posedge clk) begin
    offer_before <= rst_n && u_select.egr_offer_valid;
  end

  wire one_cycle = !(offer_before && u_select.egr_offer_valid);

`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      assert (taken);
      assert (taken_seen);
      assert (one_cycle);
    end
  end

  always @(posedge clk) begin
    cover (rst_n && start_valid && start_ready && start_path == PGT_PATH_PREEMPT[0]);
    cover (rst_n && start_valid && !start_ready);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) taken);
  assert property (@(posedge clk) disable iff (!rst_n) taken_seen);
  assert property (@(posedge clk) disable iff (!rst_n) one_cycle);
`endif

endmodule
