// Time follower lockstep miter

module pgt_time_follower_lockstep #(
    parameter integer PERIOD_NS = 8,
    parameter integer PERIOD_FRAC_NUM = 0,
    parameter integer PERIOD_FRAC_DEN = 1
) (
    input        clk,
    input        rst_n,
    input [79:0] ptp_time,
    input        ptp_step,
    input        port_clk_en,
    input        port_clk,
    input        port_rst_n
);

  localparam [31:0] NS_PER_SECOND = 32'd1_000_000_000;

  wire [79:0] gold_time;
  wire        gold_valid;
  wire        gold_step;
  wire [79:0] gate_time;
  wire        gate_valid;
  wire        gate_step;

  pgt_time_follower #(
      .PERIOD_NS      (PERIOD_NS),
      .PERIOD_FRAC_NUM(PERIOD_FRAC_NUM),
      .PERIOD_FRAC_DEN(PERIOD_FRAC_DEN)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptp_time       (ptp_time),
      .ptp_step       (ptp_step),
      .port_clk_en    (port_clk_en),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .port_time      (gold_time),
      .port_time_valid(gold_valid),
      .port_time_step (gold_step)
  );

  pgt_time_follower_gate gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptp_time       (ptp_time),
      .ptp_step       (ptp_step),
      .port_clk_en    (port_clk_en),
      .port_clk       (port_clk),
      .port_rst_n     (port_rst_n),
      .port_time      (gate_time),
      .port_time_valid(gate_valid),
      .port_time_step (gate_step)
  );

  // Compare the control state of both copies
  wire same_post = (gold.post_timer == gate.post_timer) && (gold.post_due == gate.post_due) &&
      (gold.snapshot_stale == gate.snapshot_stale) && (gold.step_pending == gate.step_pending) &&
      (gold.u_post_reset.release_chain == gate.u_post_reset.release_chain) &&
      (gold.u_post_reset.release_q == gate.u_post_reset.release_q);
  wire same_source = (gold.u_snapshot_sync.src_toggle_q == gate.u_snapshot_sync.src_toggle_q) &&
      (gold.u_snapshot_sync.src_ready_q == gate.u_snapshot_sync.src_ready_q) &&
      (gold.u_snapshot_sync.src_hold_q == gate.u_snapshot_sync.src_hold_q) &&
      (gold.u_snapshot_sync.u_src_reset_sync.release_chain ==
       gate.u_snapshot_sync.u_src_reset_sync.release_chain) &&
      (gold.u_snapshot_sync.u_src_reset_sync.release_q ==
       gate.u_snapshot_sync.u_src_reset_sync.release_q) &&
      (gold.u_snapshot_sync.u_ack_sync.sync_chain == gate.u_snapshot_sync.u_ack_sync.sync_chain);
  wire same_destination =
      (gold.u_snapshot_sync.dst_toggle_q == gate.u_snapshot_sync.dst_toggle_q) &&
      (gold.u_snapshot_sync.dst_valid_q == gate.u_snapshot_sync.dst_valid_q) &&
      (gold.u_snapshot_sync.dst_data_q == gate.u_snapshot_sync.dst_data_q) &&
      (gold.u_snapshot_sync.u_dst_reset_sync.release_chain ==
       gate.u_snapshot_sync.u_dst_reset_sync.release_chain) &&
      (gold.u_snapshot_sync.u_dst_reset_sync.release_q ==
       gate.u_snapshot_sync.u_dst_reset_sync.release_q) &&
      (gold.u_snapshot_sync.u_request_sync.sync_chain ==
       gate.u_snapshot_sync.u_request_sync.sync_chain) &&
      (gold.u_follow_reset.release_chain == gate.u_follow_reset.release_chain) &&
      (gold.u_follow_reset.release_q == gate.u_follow_reset.release_q) &&
      (gold.follow_valid == gate.follow_valid);

  // Compare the time registers once a snapshot has loaded them
  wire same_time = !gold.follow_valid || ((gold.follow_sec == gate.follow_sec) &&
      (gold.follow_ns == gate.follow_ns) && (gold.frac_acc == gate.frac_acc));

  // Keep every held snapshot inside the second
  wire legal_hold = (gold.u_snapshot_sync.src_hold_q[31:0] < NS_PER_SECOND) &&
      (gold.u_snapshot_sync.dst_data_q[31:0] < NS_PER_SECOND);

  // Start both copies in reset from any state, and keep nanoseconds legal
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n && !port_rst_n);
    assume (ptp_time[31:0] < NS_PER_SECOND);
    assert (same_post && same_source && same_destination);
    assert (same_time);
    assert (legal_hold);
    assert (gold_valid == gate_valid);
    assert (gold_time == gate_time);
    assert (gold_step == gate_step);
  end

  // Show that a snapshot is loaded and then wraps the second
  always @* cover (gold_valid && gold.u_snapshot_sync.dst_valid_q && gold.load_wrap_sum[32]);

endmodule
