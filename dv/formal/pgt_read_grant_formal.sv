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
  wire [ 77:0] txw_release;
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
      .egr_start_release      (624'd0),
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

  // Count the grants of the watch by kind, for the induction. Every cycle of
  // the watch is a loss or a grant at the opening level, a grant below that
  // level takes a loss, and each frame loaded during the watch needs three
  // grants below the opening level before its context is free again.
  localparam [PGT_CONTEXTS-1:0] EXPRESS = {(PGT_CONTEXTS / 2) {2'b01}};
  localparam [PGT_CONTEXTS-1:0] OTHERS = EXPRESS & ~(16'd1 << WATCH);

  reg  [PGT_CONTEXTS-1:0] loaded_in_watch = {PGT_CONTEXTS{1'b0}};
  reg  [             1:0] own = 2'd0;
  reg  [             7:0] opened = 8'd0;
  reg  [             7:0] plain = 8'd0;
  reg  [             3:0] ended_first = 4'd0;
  reg  [             5:0] ended_loaded = 6'd0;
  wire [PGT_CONTEXTS-1:0] context_active;
  wire [PGT_CONTEXTS-1:0] context_last;
  wire [PGT_CONTEXTS-1:0] context_sane;
  wire [PGT_CONTEXTS*2-1:0] context_open;
  wire [PGT_CONTEXTS*2-1:0] context_debt;
  genvar context_index;

  for (context_index = 0; context_index < PGT_CONTEXTS; context_index = context_index + 1)
  begin : g_ghost
    wire active = u_read.g_context[context_index].buf_active;
    wire [1:0] lead = u_read.g_context[context_index].buf_lead;
    wire [6:0] left = u_read.g_context[context_index].buf_left;
    wire [6:0] spare = left - {5'd0, lead};

    assign context_active[context_index] = active;
    assign context_last[context_index] = (left == 7'd1);

    // Opening grants a context can still take without ending a frame
    assign context_open[context_index*2+:2] = active ? lead : 2'd2;

    // Grants below the opening level that a frame loaded in the watch has had
    // beyond the three it must have, counted down from three
    assign context_debt[context_index*2+:2] =
        (active && loaded_in_watch[context_index] && (spare < 7'd3)) ? 2'd3 - spare[1:0] : 2'd0;

    // Keep the lead at most 2 and three words behind it while it runs
    assign context_sane[context_index] = (lead <= 2'd2) &&
        (!active || ((left != 7'd0) && ((lead == 2'd0) || (left >= {5'd0, lead} + 7'd3))));
  end

  function automatic [9:0] sum_over(input [PGT_CONTEXTS*2-1:0] values,
                                    input [PGT_CONTEXTS-1:0] keep);
    integer k;
    begin
      sum_over = 10'd0;
      for (k = 0; k < PGT_CONTEXTS; k = k + 1)
        if (keep[k]) sum_over = sum_over + {8'd0, values[k*2+:2]};
    end
  endfunction

  function automatic [4:0] count_of(input [PGT_CONTEXTS-1:0] value);
    integer k;
    begin
      count_of = 5'd0;
      for (k = 0; k < PGT_CONTEXTS; k = k + 1) count_of = count_of + {4'd0, value[k]};
    end
  endfunction

  wire granted_other = grant_valid && (u_read.buf_grant_index != WATCH[3:0]);
  wire granted_open = granted_other && u_read.buf_level_opening[u_read.buf_grant_index];
  wire granted_end = granted_other && OTHERS[u_read.buf_grant_index] &&
      context_last[u_read.buf_grant_index];
  wire granted_first = !loaded_in_watch[u_read.buf_grant_index];

  always @(posedge clk) begin
    if (watch_start) begin
      loaded_in_watch <= {PGT_CONTEXTS{1'b0}};
      own <= 2'd0;
      opened <= 8'd0;
      plain <= 8'd0;
      ended_first <= 4'd0;
      ended_loaded <= 6'd0;
    end else if (watching) begin
      loaded_in_watch <= loaded_in_watch | u_read.buf_loaded;
      if (grant_valid && !granted_other) own <= own + 2'd1;
      if (granted_open) opened <= opened + 8'd1;
      if (granted_other && !granted_open) plain <= plain + 8'd1;
      if (granted_end && granted_first) ended_first <= ended_first + 4'd1;
      if (granted_end && !granted_first) ended_loaded <= ended_loaded + 6'd1;
    end
  end

  wire [9:0] open_left = sum_over(context_open, OTHERS);
  wire [9:0] debt = sum_over(context_debt, OTHERS);
  wire [4:0] running_first = count_of(context_active & ~loaded_in_watch & OTHERS);
  wire watched_sane = !watching || (u_read.g_context[WATCH].buf_active &&
      (u_read.g_context[WATCH].buf_lead + own == 2'd2) &&
      (u_read.g_context[WATCH].buf_left >= 7'd3) &&
      (u_read.g_context[WATCH].buf_credit + {3'd0, own} >= 5'd2));
  wire credit_kept = u_read.g_context[WATCH].buf_credit <= PGT_TXF_CREDITS[4:0];
  wire cycles_counted = !watching ||
      ({2'd0, elapsed} <= {3'd0, losses} + {2'd0, opened} + {8'd0, own});
  wire plain_counted = !watching || (plain <= {1'b0, losses});
  wire opened_counted = !watching ||
      ({2'd0, opened} + open_left <= 10'd14 + {5'd0, ended_first, 1'b0} + {3'd0, ended_loaded, 1'b0});
  wire ends_counted = !watching || (({1'b0, ended_first} + running_first <= 5'd7) &&
      ({2'd0, ended_loaded} * 10'd3 + debt <= {2'd0, plain}));
  wire budget_kept = losses <= LOSS_BUDGET;
  wire ghost_sane = (&context_sane) && watched_sane && credit_kept && budget_kept;

`ifdef FORMAL
  always @(*) begin
    if (rst_n) assert (in_time);
    assert (ghost_sane);
    assert (cycles_counted);
    assert (plain_counted);
    assert (opened_counted);
    assert (ends_counted);
  end

  always @(posedge clk) begin
    cover (watching && !opening && elapsed > 8'd8);
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) in_time);
  assert property (@(posedge clk) disable iff (!rst_n) ghost_sane);
  assert property (@(posedge clk) disable iff (!rst_n) cycles_counted);
  assert property (@(posedge clk) disable iff (!rst_n) plain_counted);
  assert property (@(posedge clk) disable iff (!rst_n) opened_counted);
  assert property (@(posedge clk) disable iff (!rst_n) ends_counted);
`endif

endmodule
