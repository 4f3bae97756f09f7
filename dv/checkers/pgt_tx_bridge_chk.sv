// Transmit bridge checker

module pgt_tx_bridge_chk #(
    parameter integer PORT = 0,
    parameter integer DATA_WIDTH = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    slice_clk,
    input logic                    tx_clk,
    input logic                    tx_rst_n,
    input logic                    txw_valid,
    input logic                    txw_path,
    input logic                    txw_first,
    // Only the header length of the read bus is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           127:0] txw_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             1:0] txw_credit,
    input logic                    egr_start_taken,
    input logic                    egr_start_path,
    input logic                    txb_abort,
    input logic                    cfg_port_enable,
    input logic                    tx_e_valid,
    input logic [  DATA_WIDTH-1:0] tx_e_data,
    input logic [DATA_WIDTH/8-1:0] tx_e_keep,
    input logic                    tx_e_last,
    input logic                    tx_e_error,
    input logic                    tx_e_ready,
    input logic                    tx_p_valid,
    input logic [  DATA_WIDTH-1:0] tx_p_data,
    input logic [DATA_WIDTH/8-1:0] tx_p_keep,
    input logic                    tx_p_last,
    input logic                    tx_p_error,
    input logic                    tx_p_ready,
    input logic                    tx_hold,
    input logic                    tx_lpi_req,
    input logic                    ets_valid,
    input logic                    ets_ready,
    input logic [           115:0] ets_data,
    input logic                    txb_core_rst_n,
    input logic                    txb_port_rst_n,
    input logic [             1:0] txb_fifo_wr_valid,
    input logic [             1:0] txb_fifo_wr_ready,
    input logic [             1:0] txb_desc_wr_valid,
    input logic [             1:0] txb_desc_wr_ready,
    input logic [             1:0] txb_desc_rd_valid,
    input logic [             1:0] txb_desc_rd_ready,
    // Only the release fields of the descriptors are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           241:0] txb_desc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [            79:0] txb_port_time,
    input logic                    txb_port_time_valid
);

  // Flops start random, so no property holds before the first reset
  logic rst_n_seen;
  logic tx_rst_n_seen;
  logic txb_core_rst_n_seen;
  pgt_chk_arm u_arm_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(rst_n_seen)
  );
  pgt_chk_arm u_arm_port (
      .clk       (tx_clk),
      .rst_n     (tx_rst_n),
      .reset_seen(tx_rst_n_seen)
  );
  pgt_chk_arm u_arm_bridge (
      .clk       (clk),
      .rst_n     (txb_core_rst_n),
      .reset_seen(txb_core_rst_n_seen)
  );

  // A reset that starts low gives no edge, so its flops are cleared only at
  // the first clock. Judge levels in reset from the second clock on.
  bit tx_edge_seen = 1'b0;
  always @(posedge tx_clk) tx_edge_seen <= 1'b1;

  `include "pgt_defs.vh"

  localparam int KEEP_WIDTH = DATA_WIDTH / 8;
  localparam int CREDITS = DATA_WIDTH == PGT_XG_DATA_WIDTH ? PGT_TXF_CREDITS_XG : PGT_TXF_CREDITS_GE;

  // Descriptor release fields, the edge tolerance G in whole nanoseconds and
  // the limit past which a release is treated as stale after a time step
  localparam int TXD_WIDTH = 121;
  localparam int TXD_TIMED = 42;
  localparam int TXD_RELEASE_LSB = 43;
  localparam int TXD_RELEASE_WIDTH = 78;
  localparam longint EDGE_NS = DATA_WIDTH == PGT_XG_DATA_WIDTH ? 12 : 16;
  localparam longint AHEAD_NS = 4096;

  // A release found too far ahead goes at once, but the decision is three
  // port cycles old when the frame is presented, and the gap has shrunk by
  // that much since. Allow four cycles.
  localparam longint AHEAD_SHRINK_NS = DATA_WIDTH == PGT_XG_DATA_WIDTH ? 26 : 32;
  localparam longint SECOND_NS = 1_000_000_000;

  // Credits held by the buffer, as seen at the bridge boundary
  int credits[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= '{CREDITS, CREDITS};
    end else if (txb_abort) begin
      credits <= '{CREDITS, CREDITS};
    end else begin
      for (int path = 0; path < 2; path++) begin
        credits[path] <= credits[path] - int'(txw_valid && int'(txw_path) == path) + int'(txw_credit[path]);
      end
    end
  end

  // Check the core side
  for (genvar path = 0; path < 2; path++) begin : g_core

    a_word_fifo_has_room :
    assert property (@(posedge clk) disable iff (!txb_core_rst_n || !txb_core_rst_n_seen)
        txb_fifo_wr_valid[path] |-> txb_fifo_wr_ready[path])
    else $error("port %0d path %0d: word written into a full FIFO", PORT, path);

    a_desc_fifo_has_room :
    assert property (@(posedge clk) disable iff (!txb_core_rst_n || !txb_core_rst_n_seen)
        txb_desc_wr_valid[path] |-> txb_desc_wr_ready[path])
    else $error("port %0d path %0d: descriptor written into a full FIFO", PORT, path);

    a_credit_not_exceeded :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen || txb_abort) credits[path] <= CREDITS)
    else
      $error(
          "port %0d path %0d: %0d credits returned beyond the start",
          PORT,
          path,
          credits[path] - CREDITS
      );

    a_word_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen || txb_abort)
        txw_valid && int'(txw_path) == path |-> credits[path] > 0)
    else $error("port %0d path %0d: word sent without credit", PORT, path);
  end

  a_header_length :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen || txb_abort)
      txw_valid && txw_first |->
      int'(txw_data[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH]) >= PGT_FRAME_MIN &&
      int'(txw_data[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH]) <= PGT_FRAME_MAX)
  else
    $error(
        "port %0d: header length %0d out of range",
        PORT,
        txw_data[PGT_HDR_LEN_LSB+:PGT_LENGTH_WIDTH]
    );

  a_abort_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_seen) $past(
      rst_n
  ) && !$past(
      cfg_port_enable
  ) |-> txb_abort)
  else $error("port %0d: disabled without txb_abort", PORT);

  a_record_held :
  assert property (@(posedge clk) disable iff (!txb_core_rst_n || !txb_core_rst_n_seen)
      ets_valid && !ets_ready |=> ets_valid && $stable(
      ets_data
  ))
  else $error("port %0d: timestamp record changed before it was taken", PORT);

  // Check each client
  logic [1:0] client_valid;
  logic [1:0] client_ready;
  logic [1:0] client_last;
  logic [1:0] client_error;
  logic [2*KEEP_WIDTH-1:0] client_keep;
  logic [2*DATA_WIDTH-1:0] client_data;
  logic [1:0] client_open;

  assign client_valid = {tx_p_valid, tx_e_valid};
  assign client_ready = {tx_p_ready, tx_e_ready};
  assign client_last  = {tx_p_last, tx_e_last};
  assign client_error = {tx_p_error, tx_e_error};
  assign client_keep  = {tx_p_keep, tx_e_keep};
  assign client_data  = {tx_p_data, tx_e_data};

  // Track frames that have an accepted beat and no accepted last beat
  always_ff @(posedge tx_clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      client_open <= '0;
    end else begin
      for (int path = 0; path < 2; path++) begin
        if (client_valid[path] && client_ready[path]) client_open[path] <= !client_last[path];
      end
    end
  end

  for (genvar path = 0; path < 2; path++) begin : g_client
    a_beat_held :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_valid[path] && !client_ready[path] |=> client_valid[path] &&
        $stable(
        {client_data[path*DATA_WIDTH+:DATA_WIDTH], client_keep[path*KEEP_WIDTH+:KEEP_WIDTH],
                 client_last[path], client_error[path]}
    ))
    else $error("port %0d path %0d: beat changed before it was accepted", PORT, path);

    a_keep_inner :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_valid[path] && !client_last[path] |-> &client_keep[path*KEEP_WIDTH+:KEEP_WIDTH])
    else
      $error(
          "port %0d path %0d: keep %b on an inner beat",
          PORT,
          path,
          client_keep[path*KEEP_WIDTH+:KEEP_WIDTH]
      );

    a_keep_last :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_valid[path] && client_last[path] |->
        client_keep[path*KEEP_WIDTH+:KEEP_WIDTH] != '0 &&
        ((client_keep[path*KEEP_WIDTH+:KEEP_WIDTH] + 1'b1) &
         client_keep[path*KEEP_WIDTH+:KEEP_WIDTH]) == '0)
    else
      $error(
          "port %0d path %0d: keep %b on a last beat",
          PORT,
          path,
          client_keep[path*KEEP_WIDTH+:KEEP_WIDTH]
      );

    a_no_gap :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_open[path] |-> client_valid[path])
    else $error("port %0d path %0d: valid dropped inside a frame", PORT, path);

    a_start_out_of_reset :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen) $past(
        tx_rst_n
    ) && client_valid[path] && !client_open[path] && (!$past(
        client_valid[path]
    ) || $past(
        client_ready[path]
    )) |-> $past(
        txb_port_rst_n
    ))
    else $error("port %0d path %0d: frame started while the datapath was in reset", PORT, path);

    a_abort_ends_with_error :
    assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_open[path] && !txb_port_rst_n && client_valid[path] && client_ready[path] &&
        !client_last[path] |=> client_valid[path] && client_last[path] && client_error[path])
    else $error("port %0d path %0d: aborted frame not ended with the error flag", PORT, path);

    c_error_end :
    cover property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
        client_valid[path] && client_ready[path] && client_last[path] && client_error[path]);
  end

  // Gap from the follower time to a release time of 48 bits of seconds above
  // 30 bits of nanoseconds, saturated far beyond any tolerance
  function automatic longint release_gap(logic [77:0] release_time);
    longint seconds;
    seconds = longint'(release_time[77:30]) - longint'(txb_port_time[79:32]);
    if (seconds > 4) seconds = 4;
    if (seconds < -4) seconds = -4;
    return seconds * SECOND_NS + longint'(release_time[29:0]) - longint'(txb_port_time[29:0]);
  endfunction

  // Check the first beat of a timed frame against its release, by the time
  // the follower shows in that cycle, also right after a time step
  for (genvar path = 0; path < 2; path++) begin : g_release
    logic          timed;
    logic   [77:0] release_time;
    longint        gap;

    assign timed = txb_desc_rd_data[path*TXD_WIDTH+TXD_TIMED];
    assign release_time = txb_desc_rd_data[path*TXD_WIDTH+TXD_RELEASE_LSB+:TXD_RELEASE_WIDTH];
    assign gap = release_gap(release_time);

    a_release_not_early :
    assert property (@(posedge tx_clk)
        disable iff (!txb_port_rst_n || !tx_rst_n_seen)
        txb_desc_rd_ready[path] && timed && txb_port_time_valid |->
        gap <= EDGE_NS || gap > AHEAD_NS - AHEAD_SHRINK_NS)
    else
      $error(
          "port %0d path %0d: timed frame presented %0d ns before its release %0h",
          PORT,
          path,
          gap,
          release_time
      );

    c_timed_frame :
    cover property (@(posedge tx_clk) disable iff (!txb_port_rst_n)
        txb_desc_rd_ready[path] && timed && txb_port_time_valid);
  end

  // Note each start in the core, and for a preemptable start the number of
  // express starts taken before it. The start order of a frame waits in one
  // register of its path until its header writes the descriptor, so the next
  // start of that path must not come first.
  localparam int PATH_EXPRESS = PGT_PATH_EXPRESS;
  localparam int PATH_PREEMPT = PGT_PATH_PREEMPT;

  // Preemptable frames in flight are far fewer than the ring holds
  localparam int RING = 64;

  int express_started;
  int preempt_started;
  int express_before[RING];
  bit header_due[2];

  always_ff @(posedge slice_clk or negedge txb_core_rst_n) begin
    if (!txb_core_rst_n) begin
      express_started <= 0;
      preempt_started <= 0;
      header_due <= '{1'b0, 1'b0};
    end else begin
      if (txb_core_rst_n_seen && egr_start_taken) begin
        a_header_before_start :
        assert (!header_due[egr_start_path] || txb_desc_wr_valid[egr_start_path])
        else
          $error("port %0d path %0d: frame started before the header of the one before", PORT,
                 egr_start_path);
      end
      for (int path = 0; path < 2; path++) begin
        if (txb_desc_wr_valid[path]) header_due[path] <= 1'b0;
      end
      if (egr_start_taken) begin
        header_due[egr_start_path] <= 1'b1;
        if (int'(egr_start_path) == PATH_EXPRESS) begin
          express_started <= express_started + 1;
        end else begin
          express_before[preempt_started%RING] <= express_started;
          preempt_started <= preempt_started + 1;
        end
      end
    end
  end

  // Check at each first beat of a preemptable frame that every express frame
  // started before it presented its first beat in an earlier port cycle
  int express_presented;
  int preempt_presented;

  always_ff @(posedge tx_clk or negedge txb_port_rst_n) begin
    if (!txb_port_rst_n) begin
      express_presented <= 0;
      preempt_presented <= 0;
    end else begin
      if (tx_rst_n_seen && txb_desc_rd_ready[PATH_PREEMPT]) begin
        a_preempt_behind_express :
        assert (express_presented >= express_before[preempt_presented%RING])
        else
          $error(
              "port %0d: preemptable frame %0d presented with %0d of the %0d express frames started before it",
              PORT,
              preempt_presented,
              express_presented,
              express_before[preempt_presented%RING]
          );
      end
      if (txb_desc_rd_ready[PATH_EXPRESS]) express_presented <= express_presented + 1;
      if (txb_desc_rd_ready[PATH_PREEMPT]) preempt_presented <= preempt_presented + 1;
    end
  end

  c_preempt_held :
  cover property (@(posedge tx_clk) disable iff (!txb_port_rst_n)
      txb_desc_rd_valid[PATH_PREEMPT] &&
      express_presented < express_before[preempt_presented%RING]);

  a_levels_low_in_reset :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n_seen || !tx_edge_seen)
      !$past(txb_port_rst_n) && !txb_port_rst_n |-> !tx_hold && !tx_lpi_req)
  else $error("port %0d: hold or LPI request raised while the datapath is in reset", PORT);

  a_lpi_only_idle :
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n || !tx_rst_n_seen)
      tx_lpi_req |-> !tx_e_valid && !tx_p_valid)
  else $error("port %0d: LPI requested with a beat presented", PORT);

endmodule

bind pgt_tx_bridge pgt_tx_bridge_chk #(
    .PORT      (PORT),
    .DATA_WIDTH(DATA_WIDTH)
) u_tx_bridge_chk (.*);
